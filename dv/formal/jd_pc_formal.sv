// Pulse compressor formal harness

module jd_pc_formal (
    input logic        clk_i,
    input logic        start_i,
    input logic [17:0] win_length_i,
    input logic [ 9:0] comp_bins_i,
    input logic [ 1:0] ring_idx_i,
    input logic        comp_set_i,
    input logic [ 4:0] comp_shift_i,
    input logic [59:0] sample_i,
    input logic        ovr_i,
    input logic        unsettled_i,
    input logic [ 7:0] watch_i
);

  import jd_pkg::*;
  import jd_pc_sched_pkg::*;

  localparam int unsigned TimeWidth = 20;
  localparam int unsigned RefDepth = 4;
  localparam int unsigned HopMargin = CompHop;
  localparam int unsigned SpaceWidth = LenWidth + 2;
  localparam int unsigned AgeWidth = 10;
  localparam int unsigned AgeBase = ReadStart - OutWrite0;
  localparam int unsigned MaxLookAhead = (MaxCompBins < CompHop) ? MaxCompBins :
      (CompHop < MinCompBins) ? MinCompBins : CompHop;
  localparam logic [CycleWidth-1:0] StartAge = CycleWidth'(ReadStart - 1);

  typedef logic [TimeWidth-1:0] time_t;

  // Hold reset for the first two cycles
  logic [1:0] reset_count = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_count != 2'd3) begin
      reset_count <= reset_count + 2'd1;
    end
  end

  assign rst_n = (reset_count == 2'd3);

  // The same settings in every ring entry
  len_t win_length;
  ring_t ring;
  launch_regs_t launch_regs;

  assign win_length = win_length_i;

  always_comb begin
    ring = '0;
    for (int entry = 0; entry < RingDepth; entry++) begin
      ring[entry].valid = 1'b1;
      ring[entry].cfg.win_length = win_length;
      ring[entry].cfg.comp_bins = comp_bins_i;
      ring[entry].cfg.comp_set = comp_set_i;
      ring[entry].cfg.comp_shift = comp_shift_i;
    end
    launch_regs = '0;
    launch_regs.launch_mode = LAUNCH_CHIRP;
  end

  // Capture model: W + C - 1 bins, one every second cycle, and the next window at least
  // 2 * (W + C - 1 + 512) cycles after this one's bin 0
  logic in_active_q;
  logic in_gap_q;
  len_t in_bin_q;
  len_t in_last_q;
  ring_idx_t in_ring_q;
  logic [SpaceWidth-1:0] space_q;
  logic sop;
  logic bin_valid;
  dc_bin_t dc;

  assign sop = rst_n && start_i && (space_q == '0);
  assign bin_valid = sop || (in_active_q && !in_gap_q);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      in_active_q <= 1'b0;
      in_gap_q <= 1'b0;
      in_bin_q <= '0;
      in_last_q <= '0;
      in_ring_q <= '0;
      space_q <= '0;
    end else begin
      if (space_q != '0) begin
        space_q <= space_q - 1'b1;
      end
      if (sop) begin
        in_active_q <= 1'b1;
        in_gap_q <= 1'b1;
        in_bin_q <= len_t'(1);
        in_last_q <= win_length + len_t'(comp_bins_i) - len_t'(2);
        in_ring_q <= ring_idx_i;
        space_q <= SpaceWidth'(2) * (SpaceWidth'(win_length) + SpaceWidth'(comp_bins_i) - 1'b1 +
                                     SpaceWidth'(HopMargin)) - 1'b1;
      end else if (in_active_q) begin
        in_gap_q <= !in_gap_q;
        if (!in_gap_q) begin
          in_bin_q <= in_bin_q + 1'b1;
          if (in_bin_q == in_last_q) begin
            in_active_q <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    dc = '0;
    dc.hdr.valid = bin_valid;
    dc.hdr.sop = sop;
    dc.hdr.eop = !sop && in_active_q && !in_gap_q && (in_bin_q == in_last_q);
    dc.hdr.ring_idx = sop ? ring_idx_i : in_ring_q;
    dc.hdr.bin = sop ? '0 : in_bin_q[BinWidth-1:0];
    dc.ovr = bin_valid && ovr_i;
    dc.x = sample_i[59:30];
    dc.y = sample_i[29:0];
  end

  // Device under proof
  dc_bin_t pc;
  logic [CompSets-1:0] busy;
  comp_events_t events;
  logic idle;

  // Count the cycle parity from reset, as the capture does in the block
  logic odd_cycle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      odd_cycle_q <= 1'b0;
    end else begin
      odd_cycle_q <= !odd_cycle_q;
    end
  end

  jd_pulse_compress u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .launch_regs_i (launch_regs),
      .odd_cycle_i   (odd_cycle_q),
      .ring_i        (ring),
      .dc_i          (dc),
      .dc_unsettled_i(bin_valid && unsettled_i),
      .h_wr_i        ('0),
      .pc_o          (pc),
      .comp_busy_o   (busy),
      .comp_events_o (events),
      .idle_o        (idle)
  );

  // Keep the watched pair address for the whole trace
  logic [OutAddrWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= OutAddrWidth'(watch_i);
  end

  always_comb begin
    if (rst_n) begin
      assume (OutAddrWidth'(watch_i) == watch_q);
      if (sop) begin
        assume (comp_bins_i >= 10'(MinCompBins) && comp_bins_i <= 10'(MaxLookAhead));
        assume (win_length_i != '0 && win_length_i <= len_t'(MaxBins));
      end
    end
  end

  // Age of the watched pair since its last write
  logic pair_write;
  logic pair_read;
  logic written_q;
  logic [AgeWidth-1:0] age_q;

  assign pair_write = u_dut.u_outbuf.write && (u_dut.u_outbuf.write_addr == watch_q);
  assign pair_read  = u_dut.u_outbuf.read_i && (u_dut.u_outbuf.read_addr_i == watch_q);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      written_q <= 1'b0;
      age_q <= '0;
    end else if (pair_write) begin
      written_q <= 1'b1;
      age_q <= AgeWidth'(1);
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Reference of the pulses in flight, each with the cycle of its bin 0
  typedef struct packed {
    time_t stamp;
    len_t length;
    logic [9:0] comp_bins;
    ring_idx_t ring_idx;
  } ref_pulse_t;

  time_t now_q;
  ref_pulse_t [RefDepth-1:0] ref_q;
  logic [1:0] ref_head_q;
  logic [1:0] ref_tail_q;
  logic [2:0] ref_count_q;
  ref_pulse_t head;
  time_t age;
  time_t offset;
  len_t expect_bin;
  logic expect_valid;
  logic expect_last;

  assign head = ref_q[ref_head_q];
  assign age = now_q - head.stamp;
  assign offset = age - time_t'(UnitLatency);
  assign expect_bin = offset[LenWidth:1];
  assign expect_valid = (ref_count_q != '0) && (age >= time_t'(UnitLatency)) && !offset[0] &&
      (offset[TimeWidth-1:LenWidth+1] == '0) && (expect_bin < head.length);
  assign expect_last = expect_valid && (expect_bin == head.length - 1'b1);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      now_q <= '0;
      ref_head_q <= '0;
      ref_tail_q <= '0;
      ref_count_q <= '0;
      for (int entry = 0; entry < RefDepth; entry++) begin
        ref_q[entry] <= '0;
      end
    end else begin
      now_q <= now_q + 1'b1;
      if (sop) begin
        ref_q[ref_tail_q] <= '{
            stamp: now_q,
            length: win_length,
            comp_bins: comp_bins_i,
            ring_idx: ring_idx_i
        };
        ref_tail_q <= ref_tail_q + 1'b1;
      end
      if (expect_last) begin
        ref_head_q <= ref_head_q + 1'b1;
      end
      ref_count_q <= ref_count_q + 3'(sop) - 3'(expect_last);
    end
  end

`ifdef INDUCTION
  // Last window of the capture model, kept after its pulse has left
  logic seen_q;
  time_t since_q;
  len_t last_length_q;
  logic [9:0] last_bins_q;
  ring_idx_t last_ring_q;
  logic [SpaceWidth-1:0] last_space;
  len_t last_bin;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      since_q <= '0;
      last_length_q <= '0;
      last_bins_q <= '0;
      last_ring_q <= '0;
    end else if (sop) begin
      seen_q <= 1'b1;
      since_q <= time_t'(1);
      last_length_q <= win_length;
      last_bins_q <= comp_bins_i;
      last_ring_q <= ring_idx_i;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  function automatic logic [SpaceWidth-1:0] spacing(len_t length, logic [9:0] comp_bins);
    return SpaceWidth'(2) * (SpaceWidth'(length) + SpaceWidth'(comp_bins) - 1'b1 +
                             SpaceWidth'(HopMargin));
  endfunction

  assign last_space = spacing(last_length_q, last_bins_q);
  assign last_bin   = last_length_q + len_t'(last_bins_q) - len_t'(2);

  // Pulses of the reference counted from its head, and the one that the sequencer has taken
  ref_pulse_t ref_at[RefDepth];
  time_t ref_age[RefDepth];
  logic started;
  time_t read_offset;
  logic [2:0] queued;
  logic [1:0] queue_slot;
  pulse_desc_t queue_entry;
  ref_pulse_t queue_ref;

  always_comb begin
    for (int j = 0; j < RefDepth; j++) begin
      ref_at[j]  = ref_q[ref_head_q+2'(j)];
      ref_age[j] = now_q - ref_at[j].stamp;
    end
  end

  // Header that the sequencer issued a number of cycles ago, from the age of the head pulse
  function automatic bin_hdr_t issued(ref_pulse_t pulse, time_t pulse_age, int unsigned ago,
                                      logic any);
    time_t since_read;
    len_t bin;
    bin_hdr_t hdr;
    since_read = pulse_age - time_t'(ReadStart + ago);
    bin = since_read[LenWidth:1];
    hdr = '0;
    if (any && pulse_age >= time_t'(ReadStart + ago) && !since_read[0] &&
        since_read[TimeWidth-1:LenWidth+1] == '0 && bin < pulse.length) begin
      hdr.valid = 1'b1;
      hdr.sop = (bin == '0);
      hdr.eop = (bin == pulse.length - 1'b1);
      hdr.ring_idx = pulse.ring_idx;
      hdr.bin = bin[BinWidth-1:0];
    end
    return hdr;
  endfunction

  assign started = (ref_count_q != '0) && (ref_age[0] >= time_t'(ReadStart));
  assign read_offset = ref_age[0] - time_t'(ReadStart);
  assign queued = u_dut.u_events.u_queue.count_q;

  // Invariants of the capture model, the reference and the event path
  always_comb begin
    queue_slot  = '0;
    queue_entry = '0;
    queue_ref   = '0;
    if (rst_n) begin
      if (!seen_q) begin
        assert (space_q == '0 && !in_active_q && ref_count_q == '0);
      end else begin
        assert (last_length_q != '0 && last_length_q <= len_t'(MaxBins));
        assert (last_bins_q >= 10'(MinCompBins) && last_bins_q <= 10'(MaxLookAhead));
        assert (since_q != '0);
        assert (space_q == ((SpaceWidth'(since_q) < last_space) ?
                            last_space - SpaceWidth'(since_q) : '0));
        assert (in_active_q == (since_q <= time_t'(2) * time_t'(last_bin)));
        if (in_active_q) begin
          assert (in_gap_q == since_q[0]);
          assert (in_bin_q == len_t'((since_q + 1'b1) >> 1));
          assert (in_last_q == last_bin);
          assert (in_ring_q == last_ring_q);
        end
      end

      assert (ref_count_q <= 3'(RefDepth));
      assert (ref_tail_q == ref_head_q + ref_count_q[1:0]);
      if (ref_count_q != '0) begin
        assert (seen_q);
        assert (ref_age[ref_count_q-1'b1] == since_q);
        assert (ref_at[ref_count_q-1'b1].length == last_length_q);
        assert (ref_at[ref_count_q-1'b1].comp_bins == last_bins_q);
        assert (ref_at[ref_count_q-1'b1].ring_idx == last_ring_q);
        assert (ref_age[0] <= time_t'(UnitLatency) + time_t'(2) * time_t'(ref_at[0].length - 1'b1));
      end
      for (int j = 0; j < RefDepth; j++) begin
        if (3'(j) < ref_count_q) begin
          assert (ref_at[j].length != '0 && ref_at[j].length <= len_t'(MaxBins));
          assert (ref_at[j].comp_bins >= 10'(MinCompBins) && ref_at[j].comp_bins <= 10'(MaxLookAhead));
        end
        if (3'(j + 1) < ref_count_q) begin
          assert (ref_age[j] >= ref_age[j+1] && ref_age[j] - ref_age[j+1] >=
                  time_t'(spacing(ref_at[j].length, ref_at[j].comp_bins)));
        end
      end

      assert (u_dut.cycle_q == now_q[CycleWidth-1:0]);
      assert (queued == ref_count_q - 3'(started));
      assert (u_dut.u_events.u_queue.tail_q == u_dut.u_events.u_queue.head_q + queued[1:0]);
      for (int j = 0; j < RefDepth; j++) begin
        queue_slot  = u_dut.u_events.u_queue.head_q + 2'(j);
        queue_entry = pulse_desc_t'(u_dut.u_events.u_queue.entry_q[queue_slot]);
        queue_ref   = ref_at[2'(j)+2'(started)];
        if (3'(j) < queued) begin
          assert (queue_entry.stamp == queue_ref.stamp[CycleWidth-1:0]);
          assert (queue_entry.ring_idx == queue_ref.ring_idx);
          assert (queue_entry.win_length == queue_ref.length);
          assert (queue_entry.comp_bins == queue_ref.comp_bins);
        end
      end
      assert (u_dut.u_events.active_q ==
              (started && read_offset <= time_t'(2) * time_t'(ref_at[0].length - 1'b1)));
      if (u_dut.u_events.active_q) begin
        assert (u_dut.u_events.issue_q == !read_offset[0]);
        assert (u_dut.u_events.bin_q == BinWidth'((read_offset + 1'b1) >> 1));
        assert (u_dut.u_events.last_bin_q == ref_at[0].length - 1'b1);
        assert (u_dut.u_events.ring_idx_q == ref_at[0].ring_idx);
      end
      assert (u_dut.u_output.cmd_q[0] == issued(ref_at[0], ref_age[0], 1, ref_count_q != '0));
      assert (u_dut.u_output.cmd_q[1] == issued(ref_at[0], ref_age[0], 2, ref_count_q != '0));
      assert (u_dut.u_output.hdr_q == issued(ref_at[0], ref_age[0], 3, ref_count_q != '0));
    end
  end
`endif

  // Properties
  always_comb begin
    if (rst_n) begin
`ifdef BUFFER
      // Every pair is read exactly as long after its write as the schedule gives
      assert (!(u_dut.u_outbuf.write && u_dut.u_outbuf.read_i));
      if (pair_read) begin
        assert (written_q && age_q == AgeWidth'(AgeBase + 2 * watch_q));
      end
`endif

`ifdef LATENCY
      // Every bin leaves D cycles after it arrived, and no other bin leaves
      assert (ref_count_q <= 3'(RefDepth));
      assert (pc.hdr.valid == expect_valid);
      if (expect_valid) begin
        assert (pc.hdr.bin == expect_bin[BinWidth-1:0]);
        assert (pc.hdr.sop == (expect_bin == '0));
        assert (pc.hdr.eop == expect_last);
        assert (pc.hdr.ring_idx == head.ring_idx);
      end
`endif

`ifdef EVENTS
      // Event queue within its depth, and every pulse started on time
      assert (u_dut.u_events.u_queue.count_q <= 3'd4);
      assert (!u_dut.u_events.u_queue.pop_i || !u_dut.u_events.u_queue.empty_o);
      assert (!u_dut.u_events.u_queue.push_i || u_dut.u_events.u_queue.count_q != 3'd4 ||
              u_dut.u_events.u_queue.pop_i);
      assert (u_dut.u_events.empty ||
              (u_dut.u_events.cycle_i - u_dut.u_events.head.stamp) <= StartAge);
      assert (!u_dut.u_events.start || !u_dut.u_events.active_q);
`endif

`ifdef BLOCKS
      // Block queue within its depth
      assert (u_dut.u_block_queue.count_q <= 3'd4);
      assert (!u_dut.u_block_queue.pop_i || !u_dut.u_block_queue.empty_o);
      assert (!u_dut.u_block_queue.push_i || u_dut.u_block_queue.count_q != 3'd4 ||
              u_dut.u_block_queue.pop_i);
      // At most one pending feed, and a feed starts only after the previous one ended
      assert (!u_dut.u_blocks.in_sop || !u_dut.u_blocks.pending_q || u_dut.u_blocks.fire);
      assert (!u_dut.u_blocks.fire || !u_dut.u_blocks.active_q ||
              (u_dut.u_blocks.block_end &&
               u_dut.u_blocks.block_q == u_dut.u_blocks.last_block_q));
`endif

`ifdef REACH_OUTPUT
      // Fails once a pulse's last bin has left
      assert (!(pc.hdr.valid && pc.hdr.eop));
`endif

`ifdef REACH_PAIR
      // Fails once the watched pair has been written and read
      assert (!(pair_read && written_q));
`endif

`ifdef REACH_QUEUE
      // Fails once three pulses wait in the event queue
      assert (u_dut.u_events.u_queue.count_q < 3'd3);
`endif
    end
  end

endmodule
