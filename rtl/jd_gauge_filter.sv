// Gauge and high-pass filter

`ifndef SYNTHESIS
`define JD_GF_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_GF_ASSERT(name, prop)
`endif

module jd_gauge_filter (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  jd_pkg::demod_bin_t    dm_i,
    input  jd_pkg::ring_t         ring_i,
    output jd_pkg::rec_wr_t       rec_wr_o,
    output jd_pkg::gauge_bin_t    gf_o,
    output jd_pkg::pulse_counts_t pulse_counts_o
);

  import jd_pkg::*;

  localparam int unsigned LineDepth = 256;
  localparam int unsigned LineAddrWidth = $clog2(LineDepth);
  localparam int unsigned LineWidth = 64;
  localparam int unsigned DeltaWidth = StepWidth + 1;
  localparam int unsigned UpdateWidth = HpWidth + 1;
  localparam int unsigned ValueWidth = PhaseWidth;
  localparam int unsigned MaxAvgLog2 = 4;
  localparam int unsigned AvgDepth = 1 << MaxAvgLog2;
  localparam int unsigned RunWidth = MaxAvgLog2 + 1;
  localparam int unsigned SumWidth = ValueWidth + MaxAvgLog2;
  localparam int unsigned ShiftWidth = 6;
  localparam logic [RunWidth-1:0] RunOne = 1;
  localparam logic [ShiftWidth-1:0] ShiftOne = 1;
  localparam logic signed [HpWidth-1:0] HpMax = $signed({1'b0, {(HpWidth - 1) {1'b1}}});
  localparam logic signed [HpWidth-1:0] HpMin = $signed({1'b1, {(HpWidth - 1) {1'b0}}});
  localparam logic signed [HpWidth-1:0] HpZero = '0;
  localparam logic signed [UpdateWidth-1:0] UpdateZero = '0;
  localparam logic signed [ValueWidth-1:0] ValueZero = '0;
  localparam logic signed [SumWidth-1:0] SumZero = '0;
  localparam logic signed [OutWidth-1:0] OutMax = 16'sh7fff;
  localparam logic signed [OutWidth-1:0] OutMin = 16'sh8001;

  // Pulse settings used by every stage
  typedef struct packed {
    logic [8:0] gauge;
    logic [4:0] hp_k;
    out_mode_e out_mode;
    logic [2:0] avg_log2;
    logic [ShiftWidth-1:0] shift;
    logic hp_reset;
  } settings_t;

  // Bin attributes carried down the pipeline
  typedef struct packed {
    bin_hdr_t hdr;
    logic hit;
    logic stream_bad;
    logic faded;
    logic ovr;
    settings_t set;
  } bin_info_t;

  // Delay line entry
  typedef struct packed {
    logic [LineWidth-PhaseWidth-StepWidth-3:0] spare;
    logic [PhaseWidth-1:0] phase;
    logic signed [StepWidth-1:0] step;
    logic hit;
    logic faded;
  } line_t;

  // Decode the ring entry at the first bin
  settings_t ring_set;
  settings_t pulse_set_q;
  settings_t bin_set;
  ring_entry_t ring_entry;
  logic [2:0] ring_avg_log2;

  assign ring_entry = ring_i[dm_i.hdr.ring_idx];

  // Clamp AVG_LOG2 so that the history index stays in range. APPLY never passes a larger value.
  assign ring_avg_log2 = (ring_entry.cfg.avg_log2 > 3'(MaxAvgLog2)) ? 3'(MaxAvgLog2) :
      ring_entry.cfg.avg_log2;

  always_comb begin
    ring_set.gauge = ring_entry.cfg.gauge;
    ring_set.hp_k = ring_entry.cfg.hp_k;
    ring_set.out_mode = ring_entry.cfg.out_mode;
    ring_set.avg_log2 = ring_avg_log2;
    ring_set.shift = ShiftWidth'(ring_avg_log2) + ShiftWidth'(ring_entry.cfg.out_shift);
    ring_set.hp_reset = ring_entry.hp_reset;
  end

  assign bin_set = dm_i.hdr.sop ? ring_set : pulse_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_set_q <= '0;
    end else if (dm_i.hdr.valid && dm_i.hdr.sop) begin
      pulse_set_q <= ring_set;
    end
  end

  // Stage 1: register the bin
  bin_info_t info1_q;
  logic [PhaseWidth-1:0] phase1_q;
  logic signed [StepWidth-1:0] step1_q;
  record_t record1_q;
  bin_info_t info1_d;

  always_comb begin
    info1_d.hdr = dm_i.hdr;
    info1_d.hit = (dm_i.status == REC_HIT);
    info1_d.stream_bad = (dm_i.status == REC_LATE) || (dm_i.status == REC_SKIPPED) ||
        (dm_i.status == REC_STALE) || (dm_i.status == REC_RERR);
    info1_d.faded = dm_i.faded && (dm_i.status == REC_HIT);
    info1_d.ovr = dm_i.ovr;
    info1_d.set = bin_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info1_q <= '0;
    end else begin
      info1_q <= info1_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dm_i.hdr.valid) begin
      phase1_q  <= dm_i.phase;
      step1_q   <= dm_i.step;
      record1_q <= dm_i.record;
    end
  end

  // Read the partner in stage 1 and write the bin in stage 2
  logic line_ce;
  logic line_we;
  logic [LineAddrWidth-1:0] line_addr;
  line_t line_wdata;
  line_t line_rdata;
  logic [LineAddrWidth-1:0] partner_addr;
  logic edge1;

  bin_info_t info2_q;
  logic [PhaseWidth-1:0] phase2_q;
  logic signed [StepWidth-1:0] step2_q;
  record_t record2_q;
  logic edge2_q;

  assign partner_addr = info1_q.hdr.bin[LineAddrWidth-1:0] - info1_q.set.gauge[LineAddrWidth-1:0];
  assign edge1 = (BinWidth'(info1_q.set.gauge) > info1_q.hdr.bin);

  always_comb begin
    line_wdata = '0;
    line_wdata.phase = phase2_q;
    line_wdata.step = step2_q;
    line_wdata.hit = info2_q.hit;
    line_wdata.faded = info2_q.faded;
  end

  assign line_ce   = info1_q.hdr.valid || info2_q.hdr.valid;
  assign line_we   = info2_q.hdr.valid;
  assign line_addr = info2_q.hdr.valid ? info2_q.hdr.bin[LineAddrWidth-1:0] : partner_addr;

  jd_ram_sp #(
      .Words(LineDepth),
      .Bits (LineWidth)
  ) u_delay_line (
      .clk_i(clk_i),
      .ce_i(line_ce),
      .we_i(line_we),
      .addr_i(line_addr),
      .wdata_i(line_wdata),
      .rdata_o(line_rdata)
  );

  // Stage 2: wait for the partner read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info2_q <= '0;
    end else begin
      info2_q <= info1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info1_q.hdr.valid) begin
      phase2_q  <= phase1_q;
      step2_q   <= step1_q;
      record2_q <= record1_q;
      edge2_q   <= edge1;
    end
  end

  // Stage 3: register the partner read
  bin_info_t info3_q;
  logic [PhaseWidth-1:0] phase3_q;
  logic signed [StepWidth-1:0] step3_q;
  record_t record3_q;
  logic edge3_q;
  line_t partner3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info3_q <= '0;
    end else begin
      info3_q <= info2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info2_q.hdr.valid) begin
      phase3_q <= phase2_q;
      step3_q <= step2_q;
      record3_q <= record2_q;
      edge3_q <= edge2_q;
      partner3_q <= line_rdata;
    end
  end

  // Stage 4: difference across the gauge
  bin_info_t info4_q;
  logic signed [PhaseWidth-1:0] diff4_q;
  logic signed [DeltaWidth-1:0] delta4_q;
  logic signed [HpWidth-1:0] base4_q;
  record_t record4_q;
  logic pair4_q;
  logic pair3;

  assign pair3 = info3_q.hit && !info3_q.faded && partner3_q.hit && !partner3_q.faded && !edge3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info4_q <= '0;
    end else begin
      info4_q <= info3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info3_q.hdr.valid) begin
      diff4_q   <= $signed(phase3_q - partner3_q.phase);
      delta4_q  <= DeltaWidth'(step3_q) - DeltaWidth'(partner3_q.step);
      base4_q   <= info3_q.set.hp_reset ? HpZero : record3_q.hp;
      record4_q <= record3_q;
      pair4_q   <= pair3;
    end
  end

  // Stage 5: add the scaled step difference
  bin_info_t info5_q;
  logic signed [PhaseWidth-1:0] diff5_q;
  logic signed [HpWidth-1:0] base5_q;
  logic signed [UpdateWidth-1:0] preleak5_q;
  record_t record5_q;
  logic pair5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info5_q <= '0;
    end else begin
      info5_q <= info4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info4_q.hdr.valid) begin
      preleak5_q <= UpdateWidth'(base4_q) + (UpdateWidth'(delta4_q) <<< HpFracBits);
      diff5_q <= diff4_q;
      base5_q <= base4_q;
      record5_q <= record4_q;
      pair5_q <= pair4_q;
    end
  end

  // Stage 6: shift out the leak and its rounding bit
  bin_info_t info6_q;
  logic signed [PhaseWidth-1:0] diff6_q;
  logic signed [HpWidth-1:0] base6_q;
  logic signed [UpdateWidth-1:0] preleak6_q;
  logic signed [UpdateWidth-1:0] leak6_q;
  logic round6_q;
  record_t record6_q;
  logic pair6_q;
  logic bypass5;

  assign bypass5 = (info5_q.set.hp_k == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info6_q <= '0;
    end else begin
      info6_q <= info5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info5_q.hdr.valid) begin
      leak6_q <= bypass5 ? UpdateZero : (preleak5_q >>> info5_q.set.hp_k);
      round6_q <= bypass5 ? 1'b0 : preleak5_q[info5_q.set.hp_k-5'd1];
      preleak6_q <= preleak5_q;
      diff6_q <= diff5_q;
      base6_q <= base5_q;
      record6_q <= record5_q;
      pair6_q <= pair5_q;
    end
  end

  // Stage 7: subtract the leak
  // The rounding bit enters as the inverted carry-in, so u - (u >>> k) - round is one adder.
  bin_info_t info7_q;
  logic signed [PhaseWidth-1:0] diff7_q;
  logic signed [HpWidth-1:0] base7_q;
  logic signed [UpdateWidth-1:0] update7_q;
  record_t record7_q;
  logic pair7_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info7_q <= '0;
    end else begin
      info7_q <= info6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info6_q.hdr.valid) begin
      update7_q <= preleak6_q + $signed(~leak6_q) + $signed(UpdateWidth'(!round6_q));
      diff7_q   <= diff6_q;
      base7_q   <= base6_q;
      record7_q <= record6_q;
      pair7_q   <= pair6_q;
    end
  end

  // Stage 8: saturate y and write the record back
  bin_info_t info8_q;
  logic signed [PhaseWidth-1:0] diff8_q;
  logic signed [HpWidth-1:0] state8_q;
  logic signed [PhaseWidth-1:0] rate8_q;
  logic pair8_q;
  logic signed [HpWidth-1:0] state7;
  logic signed [HpWidth-1:0] write_state7;
  rec_wr_t rec_wr_q;

  always_comb begin
    if (update7_q > UpdateWidth'(HpMax)) begin
      state7 = HpMax;
    end else if (update7_q < UpdateWidth'(HpMin)) begin
      state7 = HpMin;
    end else begin
      state7 = $signed(update7_q[HpWidth-1:0]);
    end
  end

  always_comb begin
    if (!info7_q.hit) begin
      write_state7 = '0;
    end else if (!pair7_q) begin
      write_state7 = base7_q;
    end else begin
      write_state7 = state7;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info8_q  <= '0;
      rec_wr_q <= '0;
    end else begin
      info8_q <= info7_q;
      rec_wr_q.valid <= info7_q.hdr.valid;
      rec_wr_q.sop <= info7_q.hdr.sop;
      rec_wr_q.eop <= info7_q.hdr.eop;
      rec_wr_q.ring_idx <= info7_q.hdr.ring_idx;
      rec_wr_q.bin <= info7_q.hdr.bin;
      rec_wr_q.record <= record7_q;
      rec_wr_q.record.hp <= write_state7;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info7_q.hdr.valid) begin
      state8_q <= state7;
      rate8_q  <= PhaseWidth'(update7_q) - PhaseWidth'(base7_q);
      diff8_q  <= diff7_q;
      pair8_q  <= pair7_q;
    end
  end

  assign rec_wr_o = rec_wr_q;

  // Stage 9: select the output quantity
  bin_info_t info9_q;
  logic signed [ValueWidth-1:0] value9_q;
  logic good9_q;
  logic signed [ValueWidth-1:0] value8;

  always_comb begin
    case (info8_q.set.out_mode)
      OUT_PHASE: value8 = ValueWidth'(state8_q);
      OUT_STRAIN_RATE: value8 = rate8_q;
      OUT_RAW_DIFF: value8 = diff8_q;
      default: value8 = diff8_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info9_q <= '0;
    end else begin
      info9_q <= info8_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info8_q.hdr.valid) begin
      value9_q <= pair8_q ? value8 : ValueZero;
      good9_q  <= pair8_q;
    end
  end

  // Stage 10: subtract the bin that leaves the window
  bin_info_t info10_q;
  logic signed [ValueWidth:0] change10_q;
  logic window10_q;
  logic signed [ValueWidth-1:0] history_q[AvgDepth];
  logic [RunWidth-1:0] run_q;
  logic [RunWidth-1:0] run_next;
  logic [RunWidth-1:0] window_bins;
  logic signed [ValueWidth-1:0] oldest9;

  assign window_bins = RunOne << info9_q.set.avg_log2;
  assign oldest9 = info9_q.hdr.sop ? ValueZero : history_q[MaxAvgLog2'(window_bins-RunOne)];

  always_comb begin
    if (!good9_q) begin
      run_next = '0;
    end else if (info9_q.hdr.sop) begin
      run_next = RunOne;
    end else if (run_q == RunWidth'(AvgDepth)) begin
      run_next = run_q;
    end else begin
      run_next = run_q + RunOne;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info10_q <= '0;
      run_q <= '0;
    end else begin
      info10_q <= info9_q;
      if (info9_q.hdr.valid) begin
        run_q <= run_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (info9_q.hdr.valid) begin
      change10_q   <= (ValueWidth + 1)'(value9_q) - (ValueWidth + 1)'(oldest9);
      window10_q   <= (run_next >= window_bins);
      history_q[0] <= value9_q;
      for (int unsigned i = 1; i < AvgDepth; i++) begin
        history_q[i] <= info9_q.hdr.sop ? ValueZero : history_q[i-1];
      end
    end
  end

  // Stage 11: update the running sum
  bin_info_t info11_q;
  logic signed [SumWidth-1:0] sum_q;
  logic window11_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info11_q <= '0;
    end else begin
      info11_q <= info10_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info10_q.hdr.valid) begin
      sum_q <= (info10_q.hdr.sop ? SumZero : sum_q) + SumWidth'(change10_q);
      window11_q <= window10_q;
    end
  end

  // Stage 12: shift the sum
  bin_info_t info12_q;
  logic signed [SumWidth-1:0] scaled12_q;
  logic round12_q;
  logic window12_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info12_q <= '0;
    end else begin
      info12_q <= info11_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info11_q.hdr.valid) begin
      scaled12_q <= sum_q >>> info11_q.set.shift;
      round12_q  <= (info11_q.set.shift == '0) ? 1'b0 : sum_q[info11_q.set.shift-ShiftOne];
      window12_q <= window11_q;
    end
  end

  // Stage 13: round half up
  bin_info_t info13_q;
  logic signed [SumWidth-1:0] rounded13_q;
  logic window13_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info13_q <= '0;
    end else begin
      info13_q <= info12_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info12_q.hdr.valid) begin
      rounded13_q <= scaled12_q + $signed(SumWidth'(round12_q));
      window13_q  <= window12_q;
    end
  end

  // Stage 14: saturate, flag and count
  gauge_bin_t gf_q;
  pulse_counts_t counts_q;
  logic signed [OutWidth-1:0] value13;
  logic invalid13;
  logic edge_bad13;

  always_comb begin
    if (rounded13_q > SumWidth'(OutMax)) begin
      value13 = OutMax;
    end else if (rounded13_q < SumWidth'(OutMin)) begin
      value13 = OutMin;
    end else begin
      value13 = $signed(rounded13_q[OutWidth-1:0]);
    end
  end

  assign invalid13  = !window13_q;
  assign edge_bad13 = invalid13 && !info13_q.stream_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gf_q <= '0;
      counts_q <= '0;
    end else begin
      gf_q.hdr <= info13_q.hdr;
      if (info13_q.hdr.valid) begin
        gf_q.value <= invalid13 ? InvalidCode : value13;
        gf_q.stream_invalid <= info13_q.stream_bad;
        gf_q.edge_invalid <= edge_bad13;
        gf_q.faded <= info13_q.faded;
        gf_q.ovr <= info13_q.ovr;
        counts_q.ring_idx <= info13_q.hdr.ring_idx;
        counts_q.stream_invalid <= (info13_q.hdr.sop ? '0 : counts_q.stream_invalid) +
            len_t'(info13_q.stream_bad);
        counts_q.edge_invalid <= (info13_q.hdr.sop ? '0 : counts_q.edge_invalid) +
            len_t'(edge_bad13);
        counts_q.faded <= (info13_q.hdr.sop ? '0 : counts_q.faded) + len_t'(info13_q.faded);
        counts_q.ovr <= (info13_q.hdr.sop ? '0 : counts_q.ovr) + len_t'(info13_q.ovr);
      end
    end
  end

  assign gf_o = gf_q;

  // Publish the counts one cycle after the last bin
  pulse_counts_t pulse_counts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_counts_q <= '0;
    end else begin
      pulse_counts_q <= counts_q;
      pulse_counts_q.valid <= gf_q.hdr.valid && gf_q.hdr.eop;
    end
  end

  assign pulse_counts_o = pulse_counts_q;

  // Sink the fields this unit does not need
  logic unused_fields;

  assign unused_fields = ^{dm_i.mag, dm_i.mag_exp, ring_entry.valid, ring_entry.reinit,
                           ring_entry.seq, partner3_q.spare, info13_q.hit, info13_q.set};

  // Assertions
  bin_t expected_bin_q;
  logic in_pulse_q;
  logic sop_beat;
  logic gauge_ok;
  logic hp_k_ok;
  logic gf_invalid;

  assign sop_beat = dm_i.hdr.valid && dm_i.hdr.sop;
  assign gf_invalid = gf_o.stream_invalid || gf_o.edge_invalid;
  assign gauge_ok = (ring_set.gauge >= 9'd1) && (ring_set.gauge <= 9'(LineDepth));
  assign hp_k_ok = (ring_set.hp_k == '0) || ((ring_set.hp_k >= 5'd4) && (ring_set.hp_k <= 5'd16));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_bin_q <= '0;
      in_pulse_q <= 1'b0;
    end else if (dm_i.hdr.valid) begin
      expected_bin_q <= dm_i.hdr.bin + bin_t'(1);
      in_pulse_q <= !dm_i.hdr.eop;
    end
  end

  `JD_GF_ASSERT(a_bin_slot, dm_i.hdr.valid |=> !dm_i.hdr.valid)
  `JD_GF_ASSERT(a_in_pulse, dm_i.hdr.valid && !dm_i.hdr.sop |-> in_pulse_q)
  `JD_GF_ASSERT(a_sop_bin_zero, dm_i.hdr.valid && dm_i.hdr.sop |-> dm_i.hdr.bin == '0)
  `JD_GF_ASSERT(a_bins_ascend,
                dm_i.hdr.valid && !dm_i.hdr.sop && in_pulse_q |-> dm_i.hdr.bin == expected_bin_q)
  `JD_GF_ASSERT(a_gauge_range, sop_beat |-> gauge_ok)
  `JD_GF_ASSERT(a_hp_k_range, sop_beat |-> hp_k_ok)
  `JD_GF_ASSERT(a_out_mode_range, sop_beat |-> 2'(ring_entry.cfg.out_mode) != 2'd3)
  `JD_GF_ASSERT(a_avg_range, sop_beat |-> ring_entry.cfg.avg_log2 <= 3'(MaxAvgLog2))
  `JD_GF_ASSERT(a_line_port, !(info1_q.hdr.valid && info2_q.hdr.valid))
  `JD_GF_ASSERT(a_flags_exclusive, gf_o.hdr.valid |-> !(gf_o.stream_invalid && gf_o.edge_invalid))
  `JD_GF_ASSERT(a_invalid_code, gf_o.hdr.valid |-> ((gf_o.value == InvalidCode) == gf_invalid))
  `JD_GF_ASSERT(a_write_latency, dm_i.hdr.valid |-> ##8 rec_wr_o.valid)
  `JD_GF_ASSERT(a_output_latency, dm_i.hdr.valid |-> ##14 gf_o.hdr.valid)

endmodule

`undef JD_GF_ASSERT
