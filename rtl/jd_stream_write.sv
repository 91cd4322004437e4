// State streamer write side

module jd_stream_write
  import jd_pkg::*;
#(
    parameter int unsigned BufBursts = 16,
    parameter int unsigned MaxOutstanding = 32
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          enable_i,
    input  ring_t                         ring_i,
    input  rec_wr_t                       rec_wr_i,
    output logic                          aw_valid_o,
    output axi_ax_t                       aw_o,
    output logic                          w_valid_o,
    output axi_w_t                        w_o,
    output logic                          b_ready_o,
    input  logic                          aw_ready_i,
    input  logic                          w_ready_i,
    input  logic                          b_valid_i,
    input  logic    [     AxiIdWidth-1:0] b_id_i,
    input  logic                          b_error_i,
    input  logic                          map_room_i,
    output logic                          map_drop_o,
    output logic    [BurstIndexWidth-1:0] map_drop_idx_o,
    output logic                          map_fail_o,
    output logic    [BurstIndexWidth-1:0] map_fail_idx_o,
    output logic                          map_clear_o,
    output logic    [BurstIndexWidth-1:0] map_clear_idx_o,
    output logic                          res_valid_o,
    output logic    [       SeqWidth-1:0] res_seq_o,
    output logic    [  BurstIndexWidth:0] res_burst_o,
    output logic                          dropped_o,
    output logic                          berr_o,
    output logic                          idle_o
);

  localparam int unsigned EntryWidth = $clog2(BufBursts + MaxOutstanding);
  localparam int unsigned Entries = 1 << EntryWidth;
  localparam int unsigned PtrWidth = EntryWidth + 1;
  localparam int unsigned BufWidth = $clog2(BufBursts);
  localparam int unsigned BeatsPerBurst = 16;
  localparam int unsigned BeatWidth = $clog2(BeatsPerBurst);
  localparam int unsigned BaseWidth = AxiAddrWidth - 12;
  localparam int unsigned BurstAddrWidth = AxiAddrWidth - 9;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoWidth = $clog2(FifoDepth);
  localparam int unsigned PendingMax = FifoDepth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [BurstIndexWidth-1:0] burst_t;

  typedef struct packed {
    logic last;
    logic [BufWidth+BeatWidth-1:0] addr;
    logic [AxiDataWidth-1:0] data;
  } bwr_t;

  // Attempt queue, from reservation to B
  logic [Entries-1:0] q_valid_q;
  logic [Entries-1:0] q_super_q;
  burst_t q_burst_q[Entries];
  logic [SeqWidth-1:0] q_seq_q[Entries];
  logic [BurstAddrWidth-1:0] buf_addr_q[BufBursts];

  // Queue pointers: collect, complete, AW, W read, W handshake, resolve
  ptr_t col_ptr_q;
  ptr_t cc_ptr_q;
  ptr_t aw_ptr_q;
  ptr_t rd_ptr_q;
  ptr_t wd_ptr_q;
  ptr_t res_ptr_q;
  logic [BeatWidth-1:0] rd_beat_q;
  logic [BeatWidth-1:0] wd_beat_q;

  // Collection
  rec_wr_t wr_q;
  logic [SeqWidth-1:0] wr_seq_q;
  logic [BaseWidth-1:0] wr_base_q;
  logic collecting_q;
  logic [BufWidth-1:0] coll_slot_q;
  record_t lo_q;
  logic bwr_valid_q;
  bwr_t bwr_q;
  logic last_valid_q;
  logic [SeqWidth-1:0] last_seq_q;
  burst_t last_burst_q;
  logic drop_q;
  burst_t drop_burst_q;
  logic dropped_q;

  // AXI registers
  logic aw_valid_q;
  axi_ax_t aw_q;
  logic w_valid_q;
  axi_w_t w_q;
  logic b_ready_q;
  logic berr_q;
  logic res_valid_q;
  logic [SeqWidth-1:0] res_seq_q;
  logic [BurstIndexWidth:0] res_burst_q;

  // W read-ahead
  logic rd_flight_q;
  logic rd_flight_last_q;
  logic [AxiDataWidth-1:0] fifo_data_q[FifoDepth];
  logic [FifoDepth-1:0] fifo_last_q;
  logic [FifoWidth:0] fifo_wr_q;
  logic [FifoWidth:0] fifo_rd_q;
  logic [$clog2(PendingMax+1)-1:0] pending_q;

  // Record fields
  // verilator lint_off UNUSEDSIGNAL
  // Only the sequence and state base of a ring entry matter here
  ring_entry_t wr_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic [SeqWidth-1:0] wr_seq;
  logic [BaseWidth-1:0] wr_base;
  burst_t wr_burst;
  logic first;
  logic room;
  logic reserve;
  logic keep;
  logic [BufWidth-1:0] keep_slot;
  logic [4:0] since_first_q;

  assign wr_entry = ring_i[wr_q.ring_idx];
  assign wr_seq = wr_q.sop ? wr_entry.seq : wr_seq_q;
  assign wr_base = wr_q.sop ? wr_entry.cfg.state_base : wr_base_q;
  assign wr_burst = wr_q.bin[BinWidth-1:5];
  assign first = wr_q.valid && (wr_q.bin[4:0] == 5'd0) && (since_first_q == 5'd31);
  assign room = (col_ptr_q - wd_ptr_q) < ptr_t'(BufBursts);
  assign reserve = first && enable_i && room;
  assign keep = first ? reserve : (wr_q.valid && collecting_q);
  assign keep_slot = first ? col_ptr_q[BufWidth-1:0] : coll_slot_q;

  // Count records since the last first record
  // A burst starts only 32 records after the last one, whatever the bins say, so drops reach
  // the failed-write map at least 32 cycles apart and its update queue cannot overflow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_first_q <= 5'd31;
    end else if (first) begin
      since_first_q <= '0;
    end else if (wr_q.valid && (since_first_q != 5'd31)) begin
      since_first_q <= since_first_q + 5'd1;
    end
  end

  // Reserve or drop at the first record of a burst
  logic [EntryWidth-1:0] col_entry;

  assign col_entry = col_ptr_q[EntryWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      wr_seq_q <= '0;
      wr_base_q <= '0;
      collecting_q <= 1'b0;
      coll_slot_q <= '0;
      col_ptr_q <= '0;
      last_valid_q <= 1'b0;
      last_seq_q <= '0;
      last_burst_q <= '0;
      drop_q <= 1'b0;
      drop_burst_q <= '0;
    end else begin
      wr_q   <= rec_wr_i;
      drop_q <= first && !reserve;
      if (wr_q.valid && wr_q.sop) begin
        wr_seq_q  <= wr_entry.seq;
        wr_base_q <= wr_entry.cfg.state_base;
      end
      if (first) begin
        collecting_q <= reserve;
        coll_slot_q  <= col_ptr_q[BufWidth-1:0];
        last_valid_q <= 1'b1;
        last_seq_q   <= wr_seq;
        last_burst_q <= wr_burst;
        drop_burst_q <= wr_burst;
      end else if (wr_q.valid && (wr_q.bin[4:0] == 5'd31)) begin
        collecting_q <= 1'b0;
      end
      if (reserve) begin
        col_ptr_q <= col_ptr_q + ptr_t'(1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve) begin
      q_burst_q[col_entry] <= wr_burst;
      q_seq_q[col_entry] <= wr_seq;
      buf_addr_q[col_ptr_q[BufWidth-1:0]] <= {
        wr_base + BaseWidth'(wr_burst[BurstIndexWidth-1:3]), wr_burst[2:0]
      };
    end
  end

  // Pair records into beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bwr_valid_q <= 1'b0;
    end else begin
      bwr_valid_q <= keep && wr_q.bin[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep && !wr_q.bin[0]) begin
      lo_q <= wr_q.record;
    end
    if (keep && wr_q.bin[0]) begin
      bwr_q.last <= (wr_q.bin[4:0] == 5'd31);
      bwr_q.addr <= {keep_slot, wr_q.bin[4:1]};
      bwr_q.data <= {wr_q.record, lo_q};
    end
  end

  // Mark complete bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cc_ptr_q <= '0;
    end else if (bwr_valid_q && bwr_q.last) begin
      cc_ptr_q <= cc_ptr_q + ptr_t'(1'b1);
    end
  end

  // Issue AW, or discard during a drain once everything older has resolved
  logic aw_free;
  logic issue_aw;
  logic discard;
  logic [EntryWidth-1:0] aw_entry;

  assign aw_free = !aw_valid_q || aw_ready_i;
  assign aw_entry = aw_ptr_q[EntryWidth-1:0];
  assign issue_aw = enable_i && (aw_ptr_q != cc_ptr_q) &&
      ((aw_ptr_q - res_ptr_q) < ptr_t'(MaxOutstanding)) && aw_free;

  // Hold a discard off while a drop is reported, because both share the dropped strobe, and
  // while the failed-write map has no room, as for a B
  assign discard = !enable_i && (aw_ptr_q != cc_ptr_q) && (res_ptr_q == aw_ptr_q) &&
      (wd_ptr_q == aw_ptr_q) && !aw_valid_q && !drop_q && b_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_ptr_q <= '0;
    end else begin
      if (issue_aw) begin
        aw_valid_q <= 1'b1;
        aw_q.id <= '0;
        aw_q.addr <= {buf_addr_q[aw_ptr_q[BufWidth-1:0]], 9'b0};
        aw_q.len <= 8'(BeatsPerBurst - 1);
        aw_q.size <= 3'd5;
        aw_q.burst <= 2'b01;
        aw_q.lock <= 1'b0;
        aw_q.cache <= 4'b0011;
        aw_q.prot <= '0;
        aw_q.qos <= '0;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (issue_aw || discard) begin
        aw_ptr_q <= aw_ptr_q + ptr_t'(1'b1);
      end
    end
  end

  // Write buffer, one port shared by record beats and W reads
  logic w_read;
  logic [AxiDataWidth-1:0] buf_rdata;

  // Read W data once its AW is queued. Waiting for AWREADY would deadlock a subordinate
  // that takes the W data before the address.
  assign w_read = !bwr_valid_q && (rd_ptr_q != aw_ptr_q) && (pending_q < ($bits(
      pending_q
  ))'(PendingMax));

  jd_ram_sp #(
      .Words(BufBursts * BeatsPerBurst),
      .Bits (AxiDataWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .ce_i   (bwr_valid_q || w_read),
      .we_i   (bwr_valid_q),
      .addr_i (bwr_valid_q ? bwr_q.addr : {rd_ptr_q[BufWidth-1:0], rd_beat_q}),
      .wdata_i(bwr_q.data),
      .rdata_o(buf_rdata)
  );

  // Read W beats ahead into the FIFO
  logic w_accept;
  logic fifo_empty;
  logic fifo_pop;

  assign w_accept   = w_valid_q && w_ready_i;
  assign fifo_empty = (fifo_wr_q == fifo_rd_q);
  assign fifo_pop   = !fifo_empty && (!w_valid_q || w_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      rd_beat_q <= '0;
      rd_flight_q <= 1'b0;
      rd_flight_last_q <= 1'b0;
      fifo_wr_q <= '0;
      fifo_rd_q <= '0;
      fifo_last_q <= '0;
      pending_q <= '0;
      w_valid_q <= 1'b0;
      w_q <= '0;
    end else begin
      rd_flight_q <= w_read;
      rd_flight_last_q <= (rd_beat_q == BeatWidth'(BeatsPerBurst - 1));
      if (w_read) begin
        rd_beat_q <= rd_beat_q + BeatWidth'(1'b1);
        if (rd_beat_q == BeatWidth'(BeatsPerBurst - 1)) begin
          rd_ptr_q <= rd_ptr_q + ptr_t'(1'b1);
        end
      end else if (discard) begin
        rd_ptr_q <= rd_ptr_q + ptr_t'(1'b1);
      end
      if (rd_flight_q) begin
        fifo_last_q[fifo_wr_q[FifoWidth-1:0]] <= rd_flight_last_q;
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
        w_valid_q <= 1'b1;
        w_q.data  <= fifo_data_q[fifo_rd_q[FifoWidth-1:0]];
        w_q.strb  <= '1;
        w_q.last  <= fifo_last_q[fifo_rd_q[FifoWidth-1:0]];
      end else if (w_accept) begin
        w_valid_q <= 1'b0;
      end
      pending_q <= pending_q + ($bits(pending_q))'(w_read) - ($bits(pending_q))'(w_accept);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_flight_q) begin
      fifo_data_q[fifo_wr_q[FifoWidth-1:0]] <= buf_rdata;
    end
  end

  // Free the buffer slot at the last W handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_ptr_q  <= '0;
      wd_beat_q <= '0;
    end else if (w_accept) begin
      wd_beat_q <= wd_beat_q + BeatWidth'(1'b1);
      if (w_q.last) begin
        wd_ptr_q <= wd_ptr_q + ptr_t'(1'b1);
      end
    end else if (discard) begin
      wd_ptr_q <= wd_ptr_q + ptr_t'(1'b1);
    end
  end

  // Register the drop strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else begin
      dropped_q <= drop_q || discard;
    end
  end

  // Resolve attempts at B, or at a discard
  logic b_accept;
  logic b_error;
  logic [EntryWidth-1:0] res_entry;

  assign b_accept  = b_valid_i && b_ready_q;
  assign b_error   = b_error_i;
  assign res_entry = res_ptr_q[EntryWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_ptr_q <= '0;
      b_ready_q <= 1'b0;
      berr_q <= 1'b0;
    end else begin
      b_ready_q <= map_room_i;
      berr_q <= b_accept && b_error;
      if (b_accept || discard) begin
        res_ptr_q <= res_ptr_q + ptr_t'(1'b1);
      end
    end
  end

  // Attempt flags: a drop supersedes every older attempt of its burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= '0;
      q_super_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Entries; i++) begin
        if (drop_q && q_valid_q[i] && (q_burst_q[i] == drop_burst_q)) begin
          q_super_q[i] <= 1'b1;
        end
      end
      if (b_accept || discard) begin
        q_valid_q[res_entry] <= 1'b0;
      end
      if (reserve) begin
        q_valid_q[col_entry] <= 1'b1;
        q_super_q[col_entry] <= 1'b0;
      end
    end
  end

  // Failed-write map updates
  assign map_drop_o = drop_q;
  assign map_drop_idx_o = drop_burst_q;
  assign map_fail_o = (b_accept && b_error) || discard;
  assign map_fail_idx_o = q_burst_q[res_entry];
  assign map_clear_o = b_accept && !b_error && !q_super_q[res_entry];
  assign map_clear_idx_o = q_burst_q[res_entry];

  // Oldest unresolved attempt for the read interlock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_seq_q   <= '0;
      res_burst_q <= '0;
    end else if (res_ptr_q != col_ptr_q) begin
      res_valid_q <= 1'b1;
      res_seq_q   <= q_seq_q[res_entry];
      res_burst_q <= {1'b0, q_burst_q[res_entry]};
    end else begin
      res_valid_q <= last_valid_q;
      res_seq_q   <= last_seq_q;
      res_burst_q <= {1'b0, last_burst_q} + 1'b1;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;
  assign w_valid_o = w_valid_q;
  assign w_o = w_q;
  assign b_ready_o = b_ready_q;
  assign res_valid_o = res_valid_q;
  assign res_seq_o = res_seq_q;
  assign res_burst_o = res_burst_q;
  assign dropped_o = dropped_q;
  assign berr_o = berr_q;
  assign idle_o = (res_ptr_q == col_ptr_q) && !collecting_q && !wr_q.valid && !bwr_valid_q &&
      !drop_q && !dropped_q && !aw_valid_q && !w_valid_q && fifo_empty && (pending_q == '0);

  // Assertions
`ifndef SYNTHESIS
  `define JD_SW_ASSERT(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s", `"name`");

  // Auxiliary state for the properties
  logic aux_aw_valid_q;
  logic aux_aw_ready_q;
  axi_ax_t aux_aw_q;
  logic aux_w_valid_q;
  logic aux_w_ready_q;
  axi_w_t aux_w_q;
  logic aux_awed_q;
  logic [SeqWidth-1:0] aux_aw_seq_q;
  burst_t aux_aw_burst_q;
  ptr_t aux_w_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_aw_valid_q <= 1'b0;
      aux_aw_ready_q <= 1'b0;
      aux_aw_q <= '0;
      aux_w_valid_q <= 1'b0;
      aux_w_ready_q <= 1'b0;
      aux_w_q <= '0;
      aux_awed_q <= 1'b0;
      aux_aw_seq_q <= '0;
      aux_aw_burst_q <= '0;
      aux_w_owed_q <= '0;
    end else begin
      aux_aw_valid_q <= aw_valid_q;
      aux_aw_ready_q <= aw_ready_i;
      aux_aw_q <= aw_q;
      aux_w_valid_q <= w_valid_q;
      aux_w_ready_q <= w_ready_i;
      aux_w_q <= w_q;
      if (issue_aw) begin
        aux_awed_q <= 1'b1;
        aux_aw_seq_q <= q_seq_q[aw_entry];
        aux_aw_burst_q <= q_burst_q[aw_entry];
      end
      aux_w_owed_q <= aux_w_owed_q + ptr_t'(issue_aw) - ptr_t'(w_accept && w_q.last);
    end
  end

  // Writes of one pulse in ascending burst order, none twice
  logic [SeqWidth-1:0] aux_aw_entry_seq;
  burst_t aux_aw_entry_burst;

  assign aux_aw_entry_seq   = q_seq_q[aw_entry];
  assign aux_aw_entry_burst = q_burst_q[aw_entry];

  `JD_SW_ASSERT(
      a_write_order,
      !(issue_aw && aux_awed_q && (aux_aw_entry_seq == aux_aw_seq_q)) || (aux_aw_entry_burst > aux_aw_burst_q))

  // Bounds on buffer, outstanding writes and queue
  `JD_SW_ASSERT(a_buffer_bound, (col_ptr_q - wd_ptr_q) <= ptr_t'(BufBursts))
  `JD_SW_ASSERT(a_write_bound, (aw_ptr_q - res_ptr_q) <= ptr_t'(MaxOutstanding))
  `JD_SW_ASSERT(a_queue_bound, (col_ptr_q - res_ptr_q) <= ptr_t'(Entries))
  `JD_SW_ASSERT(a_pending_bound, pending_q <= ($bits(pending_q))'(PendingMax))

  // W only for a queued AW, B only for an issued write
  `JD_SW_ASSERT(a_w_after_aw, !w_accept || (aux_w_owed_q != '0))
  `JD_SW_ASSERT(a_b_issued, !b_accept || (res_ptr_q != aw_ptr_q))
  `JD_SW_ASSERT(a_b_id, !b_accept || (b_id_i == '0))
  `JD_SW_ASSERT(a_wlast, !w_accept || (w_q.last == (wd_beat_q == BeatWidth'(BeatsPerBurst - 1))))

  // AW and W held and stable until accepted
  `JD_SW_ASSERT(a_aw_stable,
                !(aux_aw_valid_q && !aux_aw_ready_q) || (aw_valid_q && (aw_q == aux_aw_q)))
  `JD_SW_ASSERT(a_w_stable, !(aux_w_valid_q && !aux_w_ready_q) || (w_valid_q && (w_q == aux_w_q)))

  // AW only for a burst whose last record has arrived
  logic aux_rec_q;
  logic [SeqWidth-1:0] aux_rec_seq_q;
  bin_t aux_rec_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_rec_q <= 1'b0;
      aux_rec_seq_q <= '0;
      aux_rec_bin_q <= '0;
    end else if (wr_q.valid) begin
      aux_rec_q <= 1'b1;
      aux_rec_seq_q <= wr_seq;
      aux_rec_bin_q <= wr_q.bin;
    end
  end

  `JD_SW_ASSERT(
      a_write_complete,
      !(issue_aw && aux_rec_q && (aux_rec_seq_q == aux_aw_entry_seq)) || ({aux_aw_entry_burst, 5'd31} <= aux_rec_bin_q))


  // Drops at least 32 cycles apart
  logic [4:0] aux_drop_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_drop_gap_q <= 5'd31;
    end else if (drop_q) begin
      aux_drop_gap_q <= '0;
    end else if (aux_drop_gap_q != 5'd31) begin
      aux_drop_gap_q <= aux_drop_gap_q + 5'd1;
    end
  end

  `JD_SW_ASSERT(a_drop_spacing, !drop_q || (aux_drop_gap_q == 5'd31))

  // One dropped strobe per drop or discard
  `JD_SW_ASSERT(a_drop_strobe, !(drop_q && discard))

  // No AW while disabled
  `JD_SW_ASSERT(a_aw_enable, !issue_aw || enable_i)

  // Records follow the bin stream rules, every burst arrives whole
  `JD_SW_ASSERT(a_burst_whole, !first || !collecting_q)
  `JD_SW_ASSERT(a_wr_eop, !(wr_q.valid && wr_q.eop) || (wr_q.bin[4:0] == 5'd31))
  `JD_SW_ASSERT(a_collect_open, !collecting_q || (aux_rec_q && (aux_rec_bin_q[4:0] != 5'd31)))
  `JD_SW_ASSERT(a_since_first, since_first_q == (aux_rec_q ? aux_rec_bin_q[4:0] : 5'd31))
  `JD_SW_ASSERT(a_wr_next, !(wr_q.valid && aux_rec_q) || (wr_q.sop ?
                ((wr_q.bin == '0) && (aux_rec_bin_q[4:0] == 5'd31)) : (wr_q.bin == aux_rec_bin_q + 1'b1)))

  // Buffer port and FIFO
  `JD_SW_ASSERT(a_fifo_bound, (fifo_wr_q - fifo_rd_q) <= (FifoWidth + 1)'(FifoDepth))
  `JD_SW_ASSERT(a_record_pairs, !(keep && wr_q.bin[0]) || !bwr_valid_q)

  // Queue pointers in order: resolve, last W, W read, AW, complete, collect
  ptr_t aux_wd_dist;
  ptr_t aux_rd_dist;
  ptr_t aux_aw_dist;
  ptr_t aux_cc_dist;
  ptr_t aux_col_dist;

  assign aux_wd_dist  = wd_ptr_q - res_ptr_q;
  assign aux_rd_dist  = rd_ptr_q - res_ptr_q;
  assign aux_aw_dist  = aw_ptr_q - res_ptr_q;
  assign aux_cc_dist  = cc_ptr_q - res_ptr_q;
  assign aux_col_dist = col_ptr_q - res_ptr_q;

  `JD_SW_ASSERT(a_ptr_order, (aux_wd_dist <= aux_rd_dist) && (aux_rd_dist <= aux_aw_dist) &&
                (aux_aw_dist <= aux_cc_dist) && (aux_cc_dist <= aux_col_dist))
  `JD_SW_ASSERT(a_b_after_w, !b_accept || (res_ptr_q != wd_ptr_q))
  `JD_SW_ASSERT(a_rd_beat, (rd_beat_q == '0) || (rd_ptr_q != aw_ptr_q))
  `JD_SW_ASSERT(a_w_owed_count, aux_w_owed_q == (aw_ptr_q - wd_ptr_q))

  // Queue flags mark exactly the attempts not yet resolved
  logic [Entries-1:0] aux_q_open;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      logic [EntryWidth-1:0] offset;
      offset = EntryWidth'(i) - res_ptr_q[EntryWidth-1:0];
      aux_q_open[i] = ptr_t'(offset) < aux_col_dist;
    end
  end

  `JD_SW_ASSERT(a_q_valid, q_valid_q == aux_q_open)

  // Beats read ahead and not yet accepted, and the position of each in its burst
  logic [FifoWidth:0] aux_fifo_count;
  logic [BeatWidth-1:0] aux_head_beat;
  logic [FifoDepth-1:0] aux_fifo_ok;

  assign aux_fifo_count = fifo_wr_q - fifo_rd_q;
  assign aux_head_beat  = wd_beat_q + BeatWidth'(w_valid_q);

  always_comb begin
    for (int unsigned j = 0; j < FifoDepth; j++) begin
      aux_fifo_ok[j] = ((FifoWidth + 1)'(j) >= aux_fifo_count) ||
          (fifo_last_q[fifo_rd_q[FifoWidth-1:0] + FifoWidth'(j)] ==
           (aux_head_beat + BeatWidth'(j) == BeatWidth'(BeatsPerBurst - 1)));
    end
  end

  `JD_SW_ASSERT(a_pending_count,
                pending_q == ($bits(pending_q))'(rd_flight_q) + aux_fifo_count +
                ($bits(pending_q))'(w_valid_q))
  `JD_SW_ASSERT(a_beat_count, ({rd_ptr_q, rd_beat_q} - {wd_ptr_q, wd_beat_q}) ==
                (PtrWidth + BeatWidth)'(pending_q))
  `JD_SW_ASSERT(a_w_last_flag, !w_valid_q || (w_q.last == (wd_beat_q == BeatWidth'(BeatsPerBurst - 1))))
  `JD_SW_ASSERT(a_fifo_last_flag, &aux_fifo_ok)
  `JD_SW_ASSERT(a_flight_last_flag, !rd_flight_q || (rd_flight_last_q ==
                (aux_head_beat + BeatWidth'(aux_fifo_count) == BeatWidth'(BeatsPerBurst - 1))))

  // At most one burst collected, held from its first record to its last beat in the buffer
  `JD_SW_ASSERT(a_collect_count, (col_ptr_q - cc_ptr_q) ==
                ptr_t'(collecting_q) + ptr_t'(bwr_valid_q && bwr_q.last))
  `JD_SW_ASSERT(a_collect_beat, !bwr_valid_q || bwr_q.last || collecting_q)
  `JD_SW_ASSERT(a_collect_slot, !collecting_q ||
                (coll_slot_q == BufWidth'(col_ptr_q - ptr_t'(1'b1))))

  // A drop follows a first record, whose count restarts
  `JD_SW_ASSERT(a_drop_first, !drop_q || (since_first_q == '0))
  `JD_SW_ASSERT(a_drop_gap, (aux_drop_gap_q == 5'd31) || (since_first_q <= aux_drop_gap_q + 5'd1))

  // Attempts ascend through the queue, from the last AW issued to the last attempt made
  function automatic logic aux_before(logic [SeqWidth-1:0] seq_a, burst_t burst_a,
                                      logic [SeqWidth-1:0] seq_b, burst_t burst_b);
    logic [SeqWidth-1:0] gap;
    gap = seq_b - seq_a;
    return (gap == '0) ? (burst_a < burst_b) : !gap[SeqWidth-1];
  endfunction

  logic [Entries-1:0] aux_q_ascend;
  logic [EntryWidth-1:0] aux_aw_prev;
  logic [SeqWidth-1:0] aux_aw_prev_seq;
  burst_t aux_aw_prev_burst;
  logic [SeqWidth-1:0] aux_aw_next_seq;
  burst_t aux_aw_next_burst;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      logic [EntryWidth-1:0] entry;
      logic [EntryWidth-1:0] next;
      entry = res_ptr_q[EntryWidth-1:0] + EntryWidth'(i);
      next = entry + EntryWidth'(1'b1);
      aux_q_ascend[i] = (ptr_t'(i) + ptr_t'(1'b1) >= aux_col_dist) ||
          aux_before(q_seq_q[entry], q_burst_q[entry], q_seq_q[next], q_burst_q[next]);
    end
  end

  assign aux_aw_prev = aw_entry - EntryWidth'(1'b1);
  assign aux_aw_prev_seq = q_seq_q[aux_aw_prev];
  assign aux_aw_prev_burst = q_burst_q[aux_aw_prev];
  assign aux_aw_next_seq = q_seq_q[aw_entry];
  assign aux_aw_next_burst = q_burst_q[aw_entry];

  `JD_SW_ASSERT(a_q_ascend, &aux_q_ascend)
  `JD_SW_ASSERT(a_aw_last, !aux_awed_q || (aw_ptr_q == res_ptr_q) ||
                ((aux_aw_prev_seq == aux_aw_seq_q) && (aux_aw_prev_burst == aux_aw_burst_q)))
  `JD_SW_ASSERT(a_aw_next, !aux_awed_q || (aw_ptr_q == col_ptr_q) ||
                aux_before(aux_aw_seq_q, aux_aw_burst_q, aux_aw_next_seq, aux_aw_next_burst))
  logic [EntryWidth-1:0] aux_col_prev;
  logic [SeqWidth-1:0] aux_col_prev_seq;
  burst_t aux_col_prev_burst;

  assign aux_col_prev = col_entry - EntryWidth'(1'b1);
  assign aux_col_prev_seq = q_seq_q[aux_col_prev];
  assign aux_col_prev_burst = q_burst_q[aux_col_prev];

  `JD_SW_ASSERT(a_q_last, (col_ptr_q == res_ptr_q) || (last_valid_q && (((aux_col_prev_seq == last_seq_q) &&
                (aux_col_prev_burst == last_burst_q)) ||
                aux_before(aux_col_prev_seq, aux_col_prev_burst, last_seq_q, last_burst_q))))
  `JD_SW_ASSERT(a_last_rec, !last_valid_q || (aux_rec_q && (((last_seq_q == aux_rec_seq_q) &&
                (last_burst_q == aux_rec_bin_q[BinWidth-1:5])) ||
                aux_before(last_seq_q, last_burst_q, aux_rec_seq_q, aux_rec_bin_q[BinWidth-1:5]))))
  `JD_SW_ASSERT(a_awed_last, !aux_awed_q || last_valid_q)
  `JD_SW_ASSERT(a_attempt_ascend, !(first && last_valid_q) ||
                aux_before(last_seq_q, last_burst_q, wr_seq, wr_burst))
  `JD_SW_ASSERT(a_aw_before_last, !aux_awed_q || !last_valid_q || ((aux_aw_seq_q == last_seq_q) &&
                (aux_aw_burst_q == last_burst_q)) ||
                aux_before(aux_aw_seq_q, aux_aw_burst_q, last_seq_q, last_burst_q))

  // Complete attempts have had their last record, and the one being collected holds the newest
  logic [Entries-1:0] aux_q_complete;
  logic [EntryWidth-1:0] aux_coll_entry;
  logic [SeqWidth-1:0] aux_coll_seq;
  burst_t aux_coll_burst;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      logic [EntryWidth-1:0] entry;
      entry = res_ptr_q[EntryWidth-1:0] + EntryWidth'(i);
      aux_q_complete[i] = (ptr_t'(i) >= aux_cc_dist) || (aux_rec_q && ((q_seq_q[entry] != aux_rec_seq_q) ||
          ({q_burst_q[entry], 5'd31} <= aux_rec_bin_q)));
    end
  end

  assign aux_coll_entry = col_entry - EntryWidth'(1'b1);
  assign aux_coll_seq   = q_seq_q[aux_coll_entry];
  assign aux_coll_burst = q_burst_q[aux_coll_entry];

  `JD_SW_ASSERT(a_q_complete, &aux_q_complete)
  `JD_SW_ASSERT(a_q_collect, (col_ptr_q == cc_ptr_q) || (aux_rec_q && (aux_coll_seq == aux_rec_seq_q) &&
                (aux_coll_burst == aux_rec_bin_q[BinWidth-1:5])))

  // Nothing accepted or requested in reset, which the formal front end cannot take as a sequence
`ifndef FORMAL
  a_reset_quiet :
  assert property (@(posedge clk_i) (!rst_ni ##1 !rst_ni) |-> !aw_valid_q && !w_valid_q && !b_ready_q)
  else $error("%m: a_reset_quiet");
`endif

  `undef JD_SW_ASSERT
`endif

endmodule
