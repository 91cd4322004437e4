// State streamer read side

module jd_stream_read
  import jd_pkg::*;
#(
    parameter int unsigned Slots = 32,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
    input  ring_t                          ring_i,
    input  rec_req_t                       rec_req_i,
    output rec_rsp_t                       rec_rsp_o,
    output logic                           ar_valid_o,
    output axi_ax_t                        ar_o,
    output logic                           r_ready_o,
    input  logic                           ar_ready_i,
    input  logic                           r_valid_i,
    input  logic     [     AxiIdWidth-1:0] r_id_i,
    input  logic     [   AxiDataWidth-1:0] r_data_i,
    input  logic                           r_error_i,
    input  logic                           r_last_i,
    input  logic                           res_valid_i,
    input  logic     [       SeqWidth-1:0] res_seq_i,
    input  logic     [  BurstIndexWidth:0] res_burst_i,
    output logic                           map_lookup_o,
    output logic     [BurstIndexWidth-1:0] map_idx_o,
    output logic     [      SlotWidth-1:0] map_slot_o,
    input  logic                           map_idle_i,
    input  logic                           map_answer_i,
    input  logic     [      SlotWidth-1:0] map_answer_slot_i,
    input  logic                           map_answer_bit_i,
    output logic                           late_o,
    output logic                           skipped_o,
    output logic                           stale_o,
    output logic                           rerr_bin_o,
    output logic                           rerr_o,
    output logic                           idle_o
);

  localparam int unsigned PtrWidth = SlotWidth + 1;
  localparam int unsigned BeatsPerBurst = 16;
  localparam int unsigned BeatWidth = $clog2(BeatsPerBurst);
  localparam int unsigned RamAddrWidth = SlotWidth + BeatWidth - 1;
  localparam int unsigned BaseWidth = AxiAddrWidth - 12;
  localparam int unsigned BurstCountWidth = BurstIndexWidth + 1;
  localparam int unsigned RecordWidth = $bits(record_t);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [BurstIndexWidth-1:0] burst_t;
  typedef logic [BurstCountWidth-1:0] count_t;

  // Read-out stage payload
  typedef struct packed {
    logic valid;
    logic read;
    rec_status_e status;
    logic ram;
    logic [RamAddrWidth-1:0] addr;
    logic half;
    logic err;
    logic orphan;
    tag_t tag;
  } ro_t;

  typedef struct packed {
    logic valid;
    logic read;
    rec_status_e status;
    logic ram;
    logic half;
    logic fail;
    logic err;
    logic orphan;
    tag_t tag;
  } ro4_t;

  typedef struct packed {
    logic valid;
    logic read;
    rec_status_e status;
    logic fail;
    logic err;
    logic orphan;
    tag_t tag;
  } ro5_t;

  typedef struct packed {
    logic ram;
    logic [RamAddrWidth-1:0] addr;
    logic [AxiDataWidth-1:0] data;
  } rbeat_t;

  // Request stage and pulse tracking
  rec_req_t req_q;
  logic req_enable_q;
  logic cur_valid_q;
  ring_idx_t cur_idx_q;
  logic [SeqWidth-1:0] cur_seq_q;
  logic [SeqWidth-1:0] cur_next_seq_q;
  logic cur_reinit_q;
  logic cur_orphan_q;

  // Read pointer
  logic rd_valid_q;
  ring_idx_t rd_idx_q;
  logic [SeqWidth-1:0] rd_seq_q;
  logic [SeqWidth-1:0] rd_prev_seq_q;
  logic [SeqWidth-1:0] rd_next_seq_q;
  count_t rd_burst_q;
  count_t rd_count_q;
  logic [BaseWidth-1:0] rd_base_q;
  logic rd_reinit_q;

  // Slot ring
  ptr_t alloc_ptr_q;
  ptr_t arr_ptr_q;
  ptr_t use_ptr_q;
  logic [BeatWidth-1:0] arr_beat_q;
  logic [TagWidth-1:0] slot_seq_q[Slots];
  burst_t slot_burst_q[Slots];
  logic [Slots-1:0] slot_fail_q;
  logic [BeatsPerBurst-1:0] slot_err_q[Slots];
  logic burst_err_q;

  // AXI registers
  logic ar_valid_q;
  axi_ax_t ar_q;
  logic r_ready_q;
  logic rbeat_valid_q;
  rbeat_t rbeat_q;
  logic rerr_q;

  // Read-out pipeline
  ro_t ro2_q;
  ro_t ro3_q;
  ro4_t ro4_q;
  ro5_t ro5_q;
  record_t rec5_q;
  rec_rsp_t rsp6_q;
  rec_rsp_t rsp7_q;
  rec_rsp_t rsp_q;
  logic late_q;
  logic skipped_q;
  logic stale_q;
  logic rerr_bin_q;

  // Request fields
  // verilator lint_off UNUSEDSIGNAL
  // Only the sequence, reinit and geometry fields of a ring entry matter here
  ring_entry_t req_entry;
  ring_entry_t next_entry;
  ring_entry_t rd_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic [SeqWidth-1:0] req_seq;
  logic req_reinit;
  logic req_orphan;
  burst_t req_burst;
  logic [BeatWidth-1:0] req_beat;
  logic req_burst_end;
  tag_t req_tag;

  assign req_entry = ring_i[req_q.ring_idx];
  assign req_seq = req_q.sop ? req_entry.seq : cur_seq_q;
  assign req_reinit = req_q.sop ? req_entry.reinit : cur_reinit_q;

  // A pulse whose bin 0 does not follow that of the previous sequence number comes after a refused
  // launch, the only launch without a window. The refused pulse wrote no record, so the tag of the
  // record that its successor reads decides nothing, and none of that pulse's bins is a hit.
  // Before the first bin 0 after reset the tag alone decides.
  assign req_orphan = req_q.sop ? cur_valid_q && (req_entry.seq != cur_next_seq_q) : cur_orphan_q;
  assign req_burst = req_q.bin[BinWidth-1:5];
  assign req_beat = req_q.bin[4:1];
  assign req_burst_end = &req_q.bin[4:0];
  assign req_tag = req_seq[TagWidth-1:0] - tag_t'(1'b1);

  // Classify the request against the slot at the use pointer
  logic [SlotWidth-1:0] use_slot;
  ptr_t arr_dist;
  ptr_t use_dist;
  ptr_t slots_used;
  logic has_entry;
  logic entry_match;
  logic arrived;
  logic flush_reinit;
  logic flush_mismatch;
  logic consume;
  ro_t ro_d;

  assign use_slot = use_ptr_q[SlotWidth-1:0];
  assign arr_dist = alloc_ptr_q - arr_ptr_q;
  assign use_dist = alloc_ptr_q - use_ptr_q;
  assign slots_used = (arr_dist > use_dist) ? arr_dist : use_dist;
  assign has_entry = (use_ptr_q != alloc_ptr_q);
  assign entry_match = has_entry && (slot_seq_q[use_slot] == req_seq[TagWidth-1:0]) &&
      (slot_burst_q[use_slot] == req_burst);
  assign arrived = (arr_dist < use_dist) || ((arr_ptr_q == use_ptr_q) && (arr_beat_q > req_beat));
  assign flush_reinit = req_q.valid && req_q.sop && req_reinit;
  assign flush_mismatch = req_q.valid && req_q.sop && !req_reinit && has_entry &&
      (slot_seq_q[use_slot] != req_seq[TagWidth-1:0]);

  always_comb begin
    ro_d = '0;
    ro_d.valid = req_q.valid;
    ro_d.ram = req_beat[0];
    ro_d.addr = {use_slot, req_beat[BeatWidth-1:1]};
    ro_d.half = req_q.bin[0];
    ro_d.err = slot_err_q[use_slot][req_beat];
    ro_d.tag = req_tag;
    ro_d.orphan = req_orphan;
    consume = 1'b0;
    if (req_reinit) begin
      ro_d.status = REC_REINIT;
    end else if (flush_mismatch || !entry_match) begin
      // A burst left unread by a drain counts as late, not skipped
      ro_d.status = req_enable_q ? REC_SKIPPED : REC_LATE;
    end else begin
      consume = req_q.valid && req_burst_end;
      if (arrived) begin
        ro_d.read   = req_q.valid;
        ro_d.status = REC_HIT;
      end else begin
        ro_d.status = REC_LATE;
      end
    end
  end

  // Issue decision
  logic [SeqWidth-1:0] res_dist;
  logic interlock_ok;
  logic ar_free;
  logic issue;

  assign res_dist = res_seq_i - rd_prev_seq_q;
  assign interlock_ok = res_valid_i && (((res_dist != '0) && !res_dist[SeqWidth-1]) ||
      ((res_dist == '0) && (res_burst_i > rd_burst_q)));
  assign ar_free = !ar_valid_q || ar_ready_i;

  // Next pulse geometry, taken only once the ring holds the next seq
  ring_idx_t next_idx;
  logic next_known;
  logic advance;

  assign next_idx = rd_idx_q + ring_idx_t'(1'b1);
  assign next_entry = ring_i[next_idx];
  assign next_known = next_entry.valid && (next_entry.seq == rd_next_seq_q);
  assign advance = rd_valid_q && (rd_reinit_q || (rd_burst_q == rd_count_q)) && cur_valid_q &&
      (rd_seq_q == cur_seq_q) && (rd_idx_q == cur_idx_q) && !req_q.valid && next_known;

  // Stop reading for a pulse whose ring entry an ARM has rewritten as reinitialized. The read
  // pointer is kept through a drain, so it can stand on the entry that the next ARM rewrites.
  logic rd_rewritten;

  assign rd_entry = ring_i[rd_idx_q];
  assign rd_rewritten = rd_valid_q && !rd_reinit_q && rd_entry.reinit && (rd_entry.seq == rd_seq_q);

  // After a drain, read only for a pulse that was launched, which the entry of the pulse after it
  // shows. The entry after the last launch keeps the configuration from before the drain, and no
  // launch will ever use it. The hold ends once the next pulse's entry, the only one without its
  // successor, reads reinitialized, which the ARM after a drain writes before the first launch.
  // That launch can be refused without a bin 0 request, so its flush cannot end the hold.
  logic drained_q;
  logic rd_held;
  logic [RingDepth-1:0] entry_open;
  logic rearmed;

  always_comb begin
    for (int unsigned k = 0; k < RingDepth; k++) begin
      entry_open[k] = ring_i[k].valid && ring_i[k].reinit &&
          !(ring_i[ring_idx_t'(k + 1)].valid &&
            (ring_i[ring_idx_t'(k + 1)].seq == ring_i[k].seq + SeqWidth'(1'b1)));
    end
  end

  assign rearmed = |entry_open;
  assign rd_held = drained_q && !next_known;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else if (!enable_i) begin
      drained_q <= 1'b1;
    end else if (rearmed) begin
      drained_q <= 1'b0;
    end
  end

  // Issue only in cycles without a request, so the skip jump and the issue never meet. Issue
  // only while the failed-write map has no update pending, so its lookup sees every resolved write.
  assign issue = enable_i && rd_valid_q && !rd_reinit_q && !rd_rewritten && !rd_held &&
      (rd_burst_q < rd_count_q) && !req_q.valid && (slots_used < ptr_t'(Slots)) && interlock_ok &&
      ar_free && map_idle_i;
  assign map_lookup_o = issue;
  assign map_idx_o = rd_burst_q[BurstIndexWidth-1:0];
  assign map_slot_o = alloc_ptr_q[SlotWidth-1:0];

  // Track the pulse being read out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      req_enable_q <= 1'b0;
      cur_valid_q <= 1'b0;
      cur_idx_q <= '0;
      cur_seq_q <= '0;
      cur_next_seq_q <= '0;
      cur_reinit_q <= 1'b0;
      cur_orphan_q <= 1'b0;
    end else begin
      req_q <= rec_req_i;
      req_enable_q <= enable_i;
      if (req_q.valid && req_q.sop) begin
        cur_valid_q <= 1'b1;
        cur_idx_q <= req_q.ring_idx;
        cur_seq_q <= req_entry.seq;
        cur_next_seq_q <= req_entry.seq + SeqWidth'(1'b1);
        cur_reinit_q <= req_entry.reinit;
        cur_orphan_q <= req_orphan;
      end
    end
  end

  // Move the read pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_idx_q <= '0;
      rd_seq_q <= '0;
      rd_prev_seq_q <= '0;
      rd_next_seq_q <= '0;
      rd_burst_q <= '0;
      rd_count_q <= '0;
      rd_base_q <= '0;
      rd_reinit_q <= 1'b0;
    end else if (flush_reinit) begin
      rd_valid_q <= 1'b1;
      rd_idx_q <= req_q.ring_idx;
      rd_seq_q <= req_entry.seq;
      rd_prev_seq_q <= req_entry.seq - SeqWidth'(1'b1);
      rd_next_seq_q <= req_entry.seq + SeqWidth'(1'b1);
      rd_burst_q <= '0;
      rd_count_q <= '0;
      rd_base_q <= req_entry.cfg.state_base;
      rd_reinit_q <= 1'b1;
    end else if (advance) begin
      rd_valid_q <= 1'b1;
      rd_idx_q <= next_idx;
      rd_seq_q <= next_entry.seq;
      rd_prev_seq_q <= rd_seq_q;
      rd_next_seq_q <= next_entry.seq + SeqWidth'(1'b1);
      rd_burst_q <= '0;
      rd_count_q <= count_t'(next_entry.cfg.win_length >> 5);
      rd_base_q <= next_entry.cfg.state_base;
      rd_reinit_q <= next_entry.reinit;
    end else if (req_q.valid && !req_reinit) begin
      if (rd_valid_q && (rd_seq_q == req_seq)) begin
        if (rd_burst_q <= count_t'(req_burst)) begin
          rd_burst_q <= count_t'(req_burst) + count_t'(1'b1);
        end
      end else if (req_q.sop && !(rd_valid_q && (rd_prev_seq_q == req_seq))) begin
        rd_valid_q <= 1'b1;
        rd_idx_q <= req_q.ring_idx;
        rd_seq_q <= req_entry.seq;
        rd_prev_seq_q <= req_entry.seq - SeqWidth'(1'b1);
        rd_next_seq_q <= req_entry.seq + SeqWidth'(1'b1);
        rd_burst_q <= count_t'(1'b1);
        rd_count_q <= count_t'(req_entry.cfg.win_length >> 5);
        rd_base_q <= req_entry.cfg.state_base;
        rd_reinit_q <= 1'b0;
      end
    end else if (rd_rewritten) begin
      rd_reinit_q <= 1'b1;
    end else if (issue) begin
      rd_burst_q <= rd_burst_q + count_t'(1'b1);
    end
  end

  // Issue AR and allocate a slot
  logic [SlotWidth-1:0] alloc_slot;
  logic [BaseWidth-1:0] ar_base;

  assign alloc_slot = alloc_ptr_q[SlotWidth-1:0];
  assign ar_base = rd_base_q + BaseWidth'(rd_burst_q[BurstIndexWidth-1:3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      alloc_ptr_q <= '0;
    end else begin
      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_q.id <= '0;
        ar_q.addr <= {ar_base, rd_burst_q[2:0], 9'b0};
        ar_q.len <= 8'(BeatsPerBurst - 1);
        ar_q.size <= 3'd5;
        ar_q.burst <= 2'b01;
        ar_q.lock <= 1'b0;
        ar_q.cache <= 4'b0011;
        ar_q.prot <= '0;
        ar_q.qos <= '0;
        alloc_ptr_q <= alloc_ptr_q + ptr_t'(1'b1);
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      slot_seq_q[alloc_slot]   <= rd_seq_q[TagWidth-1:0];
      slot_burst_q[alloc_slot] <= rd_burst_q[BurstIndexWidth-1:0];
    end
  end

  // Keep the map's answer for the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_fail_q <= '0;
    end else if (map_answer_i) begin
      slot_fail_q[map_answer_slot_i] <= map_answer_bit_i;
    end
  end

  // Consume or abandon slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_ptr_q <= '0;
    end else if (flush_reinit || flush_mismatch) begin
      use_ptr_q <= alloc_ptr_q;
    end else if (consume) begin
      use_ptr_q <= use_ptr_q + ptr_t'(1'b1);
    end
  end

  // Accept R beats
  logic r_accept;
  logic [SlotWidth-1:0] arr_slot;
  logic r_error;
  logic next_parity;

  assign r_accept = r_valid_i && r_ready_q;
  assign arr_slot = arr_ptr_q[SlotWidth-1:0];
  assign r_error = r_error_i;
  assign next_parity = arr_beat_q[0] ^ r_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_ptr_q <= '0;
      arr_beat_q <= '0;
      burst_err_q <= 1'b0;
      rerr_q <= 1'b0;
      r_ready_q <= 1'b0;
      rbeat_valid_q <= 1'b0;
    end else begin
      // Hold off the next beat when its RAM write would meet the read-out two cycles on
      r_ready_q <= !(ro_d.read && (next_parity == ro_d.ram));
      rbeat_valid_q <= r_accept;
      rerr_q <= 1'b0;
      if (r_accept) begin
        arr_beat_q <= arr_beat_q + BeatWidth'(1'b1);
        if (arr_beat_q == BeatWidth'(BeatsPerBurst - 1)) begin
          arr_ptr_q <= arr_ptr_q + ptr_t'(1'b1);
          burst_err_q <= 1'b0;
          rerr_q <= burst_err_q || r_error;
        end else begin
          burst_err_q <= burst_err_q || r_error;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_accept) begin
      rbeat_q.ram <= arr_beat_q[0];
      rbeat_q.addr <= {arr_slot, arr_beat_q[BeatWidth-1:1]};
      rbeat_q.data <= r_data_i;
      slot_err_q[arr_slot][arr_beat_q] <= r_error;
    end
  end

  // Prefetch RAMs, even beats in RAM 0 and odd beats in RAM 1
  logic [AxiDataWidth-1:0] ram_rdata[2];

  for (genvar g = 0; g < 2; g++) begin : g_ram
    logic ram_read;
    logic ram_write;

    assign ram_read  = ro3_q.read && (ro3_q.ram == (g == 1));
    assign ram_write = rbeat_valid_q && (rbeat_q.ram == (g == 1));

    jd_ram_sp #(
        .Words(Slots * BeatsPerBurst / 2),
        .Bits (AxiDataWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (ram_read || ram_write),
        .we_i   (ram_write),
        .addr_i (ram_write ? rbeat_q.addr : ro3_q.addr),
        .wdata_i(rbeat_q.data),
        .rdata_o(ram_rdata[g])
    );
  end

  // Take the map bit two stages after the slot is chosen, because the map answers three cycles
  // after the issue and a hit can be asked for three cycles after the issue
  logic [SlotWidth-1:0] ro3_slot;

  assign ro3_slot = ro3_q.addr[RamAddrWidth-1-:SlotWidth];

  // Register the selected record
  logic [AxiDataWidth-1:0] beat_data;

  assign beat_data = ram_rdata[ro4_q.ram];

  always_ff @(posedge clk_i) begin
    if (ro4_q.read) begin
      rec5_q <= ro4_q.half ? beat_data[AxiDataWidth-1-:RecordWidth] : beat_data[RecordWidth-1:0];
    end
  end

  // Final status
  rec_rsp_t rsp_d;

  always_comb begin
    rsp_d = '0;
    rsp_d.valid = ro5_q.valid;
    rsp_d.status = ro5_q.status;
    if (ro5_q.read) begin
      if (ro5_q.err) begin
        rsp_d.status = REC_RERR;
      end else begin
        rsp_d.record = rec5_q;
        if (ro5_q.fail || ro5_q.orphan || (rec5_q.tag != ro5_q.tag)) begin
          rsp_d.status = REC_STALE;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro2_q <= '0;
      ro3_q <= '0;
      ro4_q <= '0;
      ro5_q <= '0;
      rsp6_q <= '0;
      rsp7_q <= '0;
      rsp_q <= '0;
      late_q <= 1'b0;
      skipped_q <= 1'b0;
      stale_q <= 1'b0;
      rerr_bin_q <= 1'b0;
    end else begin
      ro2_q <= ro_d;
      ro3_q <= ro2_q;
      ro4_q <= '{
          valid: ro3_q.valid,
          read: ro3_q.read,
          status: ro3_q.status,
          ram: ro3_q.ram,
          half: ro3_q.half,
          fail: slot_fail_q[ro3_slot],
          err: ro3_q.err,
          orphan: ro3_q.orphan,
          tag: ro3_q.tag
      };
      ro5_q <= '{
          valid: ro4_q.valid,
          read: ro4_q.read,
          status: ro4_q.status,
          fail: ro4_q.fail,
          err: ro4_q.err,
          orphan: ro4_q.orphan,
          tag: ro4_q.tag
      };
      rsp6_q <= rsp_d;
      rsp7_q <= rsp6_q;
      rsp_q <= rsp7_q;
      late_q <= rsp7_q.valid && (rsp7_q.status == REC_LATE);
      skipped_q <= rsp7_q.valid && (rsp7_q.status == REC_SKIPPED);
      stale_q <= rsp7_q.valid && (rsp7_q.status == REC_STALE);
      rerr_bin_q <= rsp7_q.valid && (rsp7_q.status == REC_RERR);
    end
  end

  assign rec_rsp_o = rsp_q;
  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;
  assign r_ready_o = r_ready_q;
  assign late_o = late_q;
  assign skipped_o = skipped_q;
  assign stale_o = stale_q;
  assign rerr_bin_o = rerr_bin_q;
  assign rerr_o = rerr_q;
  assign idle_o = !ar_valid_q && (alloc_ptr_q == arr_ptr_q) && !req_q.valid && !ro2_q.valid &&
      !ro3_q.valid && !ro4_q.valid && !ro5_q.valid && !rsp6_q.valid && !rsp7_q.valid;

  // Assertions
`ifndef SYNTHESIS
  `define JD_SR_ASSERT(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s", `"name`");

  // Auxiliary state for the properties
  logic aux_ar_valid_q;
  logic aux_ar_ready_q;
  axi_ax_t aux_ar_q;
  logic aux_issued_q;
  logic [SeqWidth-1:0] aux_issue_seq_q;
  count_t aux_issue_burst_q;
  logic [RecReadLatency-1:0] aux_req_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_ar_valid_q <= 1'b0;
      aux_ar_ready_q <= 1'b0;
      aux_ar_q <= '0;
      aux_issued_q <= 1'b0;
      aux_issue_seq_q <= '0;
      aux_issue_burst_q <= '0;
      aux_req_pipe_q <= '0;
    end else begin
      aux_ar_valid_q <= ar_valid_q;
      aux_ar_ready_q <= ar_ready_i;
      aux_ar_q <= ar_q;
      aux_req_pipe_q <= {aux_req_pipe_q[RecReadLatency-2:0], rec_req_i.valid};
      if (issue) begin
        aux_issued_q <= 1'b1;
        aux_issue_seq_q <= rd_seq_q;
        aux_issue_burst_q <= rd_burst_q;
      end
    end
  end

  // Reads of one pulse in ascending burst order, none twice
  `JD_SR_ASSERT(
      a_read_order,
      !(issue && aux_issued_q && (rd_seq_q == aux_issue_seq_q)) || (rd_burst_q > aux_issue_burst_q))

  // A read is issued only for bursts after every bin already asked for in its pulse
  logic aux_asked_q;
  logic [SeqWidth-1:0] aux_asked_seq_q;
  burst_t aux_asked_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_asked_q <= 1'b0;
      aux_asked_seq_q <= '0;
      aux_asked_burst_q <= '0;
    end else if (req_q.valid && !req_reinit) begin
      aux_asked_q <= 1'b1;
      aux_asked_seq_q <= req_seq;
      aux_asked_burst_q <= req_burst;
    end
  end

  `JD_SR_ASSERT(
      a_read_ahead,
      !(issue && aux_asked_q && (aux_asked_seq_q == rd_seq_q)) || (rd_burst_q > count_t'(aux_asked_burst_q)))

  // Outstanding reads and slot pointers in range
  `JD_SR_ASSERT(a_read_bound, slots_used <= ptr_t'(Slots))
  `JD_SR_ASSERT(a_use_behind_alloc, use_dist <= ptr_t'(Slots))
  `JD_SR_ASSERT(a_arr_behind_alloc, arr_dist <= ptr_t'(Slots))

  // R only for an issued read, with ID 0 and RLAST on the sixteenth beat
  `JD_SR_ASSERT(a_r_issued, !r_accept || (arr_ptr_q != alloc_ptr_q))
  `JD_SR_ASSERT(a_r_id, !r_accept || (r_id_i == '0))
  `JD_SR_ASSERT(a_r_last, !r_accept || (r_last_i == (arr_beat_q == BeatWidth'(BeatsPerBurst - 1))))

  // AR held and stable until accepted
  `JD_SR_ASSERT(a_ar_stable,
                !(aux_ar_valid_q && !aux_ar_ready_q) || (ar_valid_q && (ar_q == aux_ar_q)))

  // No AR issued while disabled, for a reinitialized pulse or against the interlock
  `JD_SR_ASSERT(a_ar_enable, !issue || enable_i)
  `JD_SR_ASSERT(a_ar_reinit, !issue || !rd_reinit_q)
  `JD_SR_ASSERT(a_ar_rewritten, !issue || !(rd_entry.reinit && (rd_entry.seq == rd_seq_q)))
  `JD_SR_ASSERT(a_ar_launched, !issue || !drained_q || next_known)
  `JD_SR_ASSERT(a_ar_interlock, !issue || interlock_ok)

  // The hold starts only in a drain, and ends only with the read pointer on a launched,
  // reinitialized or rewritten pulse
  logic aux_enable_q;
  logic aux_drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_enable_q  <= 1'b0;
      aux_drained_q <= 1'b0;
    end else begin
      aux_enable_q  <= enable_i;
      aux_drained_q <= drained_q;
    end
  end

  `JD_SR_ASSERT(a_hold_start, !drained_q || aux_drained_q || !aux_enable_q)
  `JD_SR_ASSERT(a_hold_end, !(drained_q && enable_i && rearmed) || !rd_valid_q || rd_reinit_q ||
                rd_rewritten || next_known)

  // Prefetch RAM port used once per cycle
  `JD_SR_ASSERT(a_ram_port, !(rbeat_valid_q && ro3_q.read && (rbeat_q.ram == ro3_q.ram)))

  // Consumption in order within the pulse
  logic [TagWidth-1:0] aux_use_seq;
  burst_t aux_use_burst;

  assign aux_use_seq   = slot_seq_q[use_slot];
  assign aux_use_burst = slot_burst_q[use_slot];

  `JD_SR_ASSERT(
      a_use_order,
      !(req_q.valid && !req_reinit && has_entry && (aux_use_seq == req_seq[TagWidth-1:0])) || (aux_use_burst >= req_burst))

  // Requests follow the bin stream rules
  `JD_SR_ASSERT(a_req_eop, !(req_q.valid && req_q.eop) || req_burst_end)
  `JD_SR_ASSERT(a_req_entry, !(req_q.valid && req_q.sop) || req_entry.valid)

  // Fixed response latency
  `JD_SR_ASSERT(a_rsp_latency, rsp_q.valid == aux_req_pipe_q[RecReadLatency-1])
  `JD_SR_ASSERT(a_pipe_valid, {rsp7_q.valid, rsp6_q.valid, ro5_q.valid, ro4_q.valid, ro3_q.valid,
                               ro2_q.valid, req_q.valid} == aux_req_pipe_q[RecReadLatency-2:0])

  // Every bin not served from memory counted with its response
  `JD_SR_ASSERT(a_late_counted, late_q == (rsp_q.valid && (rsp_q.status == REC_LATE)))
  `JD_SR_ASSERT(a_skipped_counted, skipped_q == (rsp_q.valid && (rsp_q.status == REC_SKIPPED)))
  `JD_SR_ASSERT(a_stale_counted, stale_q == (rsp_q.valid && (rsp_q.status == REC_STALE)))
  `JD_SR_ASSERT(a_rerr_counted, rerr_bin_q == (rsp_q.valid && (rsp_q.status == REC_RERR)))

  // The map has answered for a slot before a hit in it takes the answer
  logic [Slots-1:0] aux_map_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_map_wait_q <= '0;
    end else begin
      if (map_answer_i) begin
        aux_map_wait_q[map_answer_slot_i] <= 1'b0;
      end
      if (issue) begin
        aux_map_wait_q[alloc_slot] <= 1'b1;
      end
    end
  end

  // Carry the wait with the read, dropping it when the answer lands in time for the third stage
  logic [SlotWidth-1:0] aux_ro2_slot;
  logic aux_wait2_q;
  logic aux_wait3_q;

  assign aux_ro2_slot = ro2_q.addr[RamAddrWidth-1-:SlotWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_wait2_q <= 1'b0;
      aux_wait3_q <= 1'b0;
    end else begin
      aux_wait2_q <= ro_d.read && aux_map_wait_q[use_slot] &&
          !(map_answer_i && (map_answer_slot_i == use_slot));
      aux_wait3_q <= aux_wait2_q && !(map_answer_i && (map_answer_slot_i == aux_ro2_slot));
    end
  end

  `JD_SR_ASSERT(a_map_in_time, !ro3_q.read || !aux_wait3_q)
  `JD_SR_ASSERT(a_map_one_lookup, !issue || !aux_map_wait_q[alloc_slot])

  // Sequence links of the read pointer, and a burst in arrival only for an issued read
  `JD_SR_ASSERT(a_rd_links, !rd_valid_q || (rd_prev_seq_q == rd_seq_q - SeqWidth'(1'b1)) &&
                (rd_next_seq_q == rd_seq_q + SeqWidth'(1'b1)))
  `JD_SR_ASSERT(a_arr_beat, (arr_beat_q == '0) || (arr_ptr_q != alloc_ptr_q))

  // The read pointer is past the last read issued and past every bin asked for in its pulse,
  // except on a reinitialized pulse, whose number an ARM can give to a pulse already read ahead
  logic [SeqWidth-1:0] aux_issue_dist;
  logic [SeqWidth-1:0] aux_asked_dist;

  assign aux_issue_dist = rd_seq_q - aux_issue_seq_q;
  assign aux_asked_dist = rd_seq_q - aux_asked_seq_q;

  `JD_SR_ASSERT(a_read_next, !aux_issued_q || rd_reinit_q || ((aux_issue_dist == '0) ?
                (rd_burst_q > aux_issue_burst_q) : !aux_issue_dist[SeqWidth-1]))
  `JD_SR_ASSERT(a_asked_next, !(rd_valid_q && !rd_reinit_q && aux_asked_q && (aux_asked_dist == '0)) ||
                (rd_burst_q > count_t'(aux_asked_burst_q)))

  // The read pointer is kept through a drain, so a pulse whose reads wait in the slots finds it
  `JD_SR_ASSERT(a_rd_kept, !cur_valid_q || rd_valid_q)
  `JD_SR_ASSERT(a_rd_on_slots, !(req_q.valid && req_q.sop && !req_reinit && has_entry &&
                (aux_use_seq == req_seq[TagWidth-1:0])) || (rd_valid_q &&
                ((rd_seq_q == req_seq) || (rd_prev_seq_q == req_seq))))

  // The newest slot holds the last read issued, and slots ascend from the use pointer
  logic [SlotWidth-1:0] aux_last_slot;
  logic [SlotWidth-1:0] aux_next_slot;
  logic [TagWidth-1:0] aux_last_seq;
  burst_t aux_last_burst;
  logic [TagWidth-1:0] aux_next_seq;
  burst_t aux_next_burst;
  logic [TagWidth-1:0] aux_slot_dist;

  assign aux_last_slot  = alloc_slot - SlotWidth'(1'b1);
  assign aux_next_slot  = use_slot + SlotWidth'(1'b1);
  assign aux_last_seq   = slot_seq_q[aux_last_slot];
  assign aux_last_burst = slot_burst_q[aux_last_slot];
  assign aux_next_seq   = slot_seq_q[aux_next_slot];
  assign aux_next_burst = slot_burst_q[aux_next_slot];
  assign aux_slot_dist  = aux_next_seq - aux_use_seq;

  `JD_SR_ASSERT(a_slot_none, aux_issued_q ||
                ((alloc_ptr_q == '0) && (use_ptr_q == '0) && (arr_ptr_q == '0)))
  `JD_SR_ASSERT(a_slot_last, !aux_issued_q || ((aux_last_seq == aux_issue_seq_q[TagWidth-1:0]) &&
                (aux_last_burst == aux_issue_burst_q[BurstIndexWidth-1:0])))
  `JD_SR_ASSERT(a_slot_ascend, (use_dist < ptr_t'(2)) || ((aux_slot_dist == '0) ?
                (aux_next_burst > aux_use_burst) : !aux_slot_dist[TagWidth-1]))

  // Nothing accepted or requested in reset, which the formal front end cannot take as a sequence
`ifndef FORMAL
  a_reset_quiet :
  assert property (@(posedge clk_i) (!rst_ni ##1 !rst_ni) |-> !ar_valid_q && !r_ready_q)
  else $error("%m: a_reset_quiet");
`endif

  `undef JD_SR_ASSERT
`endif

endmodule
