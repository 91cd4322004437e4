// Phase demodulator

`ifndef SYNTHESIS
`define JD_DEMOD_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_DEMOD_ASSERT(name, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_phase_demod #(
    parameter int unsigned Stages = jd_demod_pkg::CordicStages
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  jd_pkg::dc_bin_t       dc_i,
    input  jd_pkg::ring_t         ring_i,
    output jd_pkg::rec_req_t      rec_req_o,
    input  jd_pkg::rec_rsp_t      rec_rsp_i,
    output jd_pkg::demod_bin_t    dm_o,
    output jd_pkg::demod_events_t demod_events_o
);

  import jd_pkg::*;

  import jd_demod_pkg::*;

  // Size the side store for one bin every other cycle. A bin is read back 13 cycles after it is
  // parked, plus two for each CORDIC stage.
  localparam int unsigned ParkedCycles = 13 + 2 * Stages;
  localparam int unsigned StoreDepth = 2 ** $clog2((ParkedCycles + 1) / 2);
  localparam int unsigned StoreBits = $clog2(StoreDepth);

  if (StoreDepth > HeldDepth) begin : g_depth_check
    $error(
        "jd_phase_demod: %0d CORDIC stages need a side store of %0d entries", Stages, StoreDepth
    );
  end

  // Input beat and record request
  dc_bin_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q <= dc_i;
    end
  end

  always_comb begin
    rec_req_o.valid = in_q.hdr.valid;
    rec_req_o.sop = in_q.hdr.sop;
    rec_req_o.eop = in_q.hdr.eop;
    rec_req_o.ring_idx = in_q.hdr.ring_idx;
    rec_req_o.bin = in_q.hdr.bin;
  end

  // Delay the samples to meet the record
  dc_bin_t delay_q[RecReadLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < RecReadLatency; i++) begin
        delay_q[i] <= '0;
      end
    end else begin
      delay_q[0] <= in_q;
      for (int unsigned i = 1; i < RecReadLatency; i++) begin
        delay_q[i] <= delay_q[i-1];
      end
    end
  end

  dc_bin_t meet_bin;
  assign meet_bin = delay_q[RecReadLatency-1];

  // Park the fields that skip the arithmetic
  held_t held_mem[StoreDepth];
  held_t held_d;
  held_idx_t entry_q;
  rec_status_e meet_status;

  always_comb begin
    meet_status = rec_rsp_i.valid ? rec_rsp_i.status : REC_LATE;
    held_d.hdr = meet_bin.hdr;
    held_d.ovr = meet_bin.ovr;
    held_d.status = meet_status;
    held_d.x = meet_bin.x;
    held_d.y = meet_bin.y;
    held_d.phase = rec_rsp_i.record.phase;
    held_d.hp = rec_rsp_i.record.hp;
  end

  always_ff @(posedge clk_i) begin
    if (meet_bin.hdr.valid) begin
      held_mem[entry_q[StoreBits-1:0]] <= held_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (meet_bin.hdr.valid) begin
      entry_q <= entry_q + 1'b1;
    end
  end

  // Register the sample pair
  meet_t meet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meet_q <= '0;
    end else begin
      meet_q.ctl.valid <= meet_bin.hdr.valid;
      meet_q.ctl.sop <= meet_bin.hdr.sop;
      meet_q.ctl.ring_idx <= meet_bin.hdr.ring_idx;
      meet_q.ctl.entry <= entry_q;
      meet_q.x <= meet_bin.x;
      meet_q.y <= meet_bin.y;
      meet_q.x_prev <= rec_rsp_i.record.prev_x;
      meet_q.y_prev <= rec_rsp_i.record.prev_y;
    end
  end

  // Form partial products
  iq_t [7:0] factor_a;
  iq_t [7:0] factor_b;
  partial_t partial_d;
  partial_t partial_q;

  always_comb begin
    factor_a[0]   = meet_q.x.i;
    factor_b[0]   = meet_q.x_prev.i;
    factor_a[1]   = meet_q.x.q;
    factor_b[1]   = meet_q.x_prev.q;
    factor_a[2]   = meet_q.y.i;
    factor_b[2]   = meet_q.y_prev.i;
    factor_a[3]   = meet_q.y.q;
    factor_b[3]   = meet_q.y_prev.q;
    factor_a[4]   = meet_q.x.q;
    factor_b[4]   = meet_q.x_prev.i;
    factor_a[5]   = meet_q.x.i;
    factor_b[5]   = meet_q.x_prev.q;
    factor_a[6]   = meet_q.y.q;
    factor_b[6]   = meet_q.y_prev.i;
    factor_a[7]   = meet_q.y.i;
    factor_b[7]   = meet_q.y_prev.q;

    partial_d.ctl = meet_q.ctl;
    for (int p = 0; p < 8; p++) begin
      partial_d.high[p] = partial_high_t'(factor_a[p]) *
          partial_high_t'($signed(factor_b[p][IqWidth-1:8]));
      partial_d.low[p] = partial_low_t'(factor_a[p]) * partial_low_t'({1'b0, factor_b[p][7:0]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else begin
      partial_q <= partial_d;
    end
  end

  // Complete the products
  product_t product_d;
  product_t product_q;

  always_comb begin
    product_d.ctl = partial_q.ctl;
    for (int p = 0; p < 8; p++) begin
      product_d.word[p] = product_word_t'({partial_q.high[p], 8'b0})
          + product_word_t'(partial_q.low[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else begin
      product_q <= product_d;
    end
  end

  // Sum per polarization
  pair_t pair_d;
  pair_t pair_q;

  always_comb begin
    pair_d.ctl = product_q.ctl;
    pair_d.pair[0] = pair_word_t'(product_q.word[0]) + pair_word_t'(product_q.word[1]);
    pair_d.pair[1] = pair_word_t'(product_q.word[2]) + pair_word_t'(product_q.word[3]);
    pair_d.pair[2] = pair_word_t'(product_q.word[4]) - pair_word_t'(product_q.word[5]);
    pair_d.pair[3] = pair_word_t'(product_q.word[6]) - pair_word_t'(product_q.word[7]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else begin
      pair_q <= pair_d;
    end
  end

  // Sum both polarizations
  sum_t sum_d;
  sum_t sum_q;

  always_comb begin
    sum_d.ctl = pair_q.ctl;
    sum_d.re  = sum_word_t'(pair_q.pair[0]) + sum_word_t'(pair_q.pair[1]);
    sum_d.im  = sum_word_t'(pair_q.pair[2]) + sum_word_t'(pair_q.pair[3]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_d;
    end
  end

  // Fold z into the right half-plane
  abs_t abs_d;
  abs_t abs_q;

  always_comb begin
    abs_d.ctl = sum_q.ctl;
    abs_d.re_neg = (sum_q.re < 0);
    abs_d.y_neg = (sum_q.re < 0) ^ (sum_q.im < 0);
    abs_d.im_zero = (sum_q.im == 0);
    abs_d.re_abs = AbsWidth'($unsigned(sum_q.re < 0 ? -sum_q.re : sum_q.re));
    abs_d.im_abs = AbsWidth'($unsigned(sum_q.im < 0 ? -sum_q.im : sum_q.im));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abs_q <= '0;
    end else begin
      abs_q <= abs_d;
    end
  end

  // Normalize by whole bytes
  coarse_t coarse_d;
  coarse_t coarse_q;
  logic [SumWidth-1:0] either_abs;

  always_comb begin
    either_abs = {1'b0, abs_q.re_abs | abs_q.im_abs};
    coarse_d.ctl = abs_q.ctl;
    coarse_d.re_neg = abs_q.re_neg;
    coarse_d.y_neg = abs_q.y_neg;
    coarse_d.im_zero = abs_q.im_zero;
    coarse_d.zero = (either_abs == '0);

    if (either_abs[31:24] != '0) begin
      coarse_d.coarse = 2'd0;
    end else if (either_abs[23:16] != '0) begin
      coarse_d.coarse = 2'd1;
    end else if (either_abs[15:8] != '0) begin
      coarse_d.coarse = 2'd2;
    end else begin
      coarse_d.coarse = 2'd3;
    end

    coarse_d.re_shifted = {1'b0, abs_q.re_abs} << {coarse_d.coarse, 3'b000};
    coarse_d.im_shifted = {1'b0, abs_q.im_abs} << {coarse_d.coarse, 3'b000};
    case (coarse_d.coarse)
      2'd0: coarse_d.lead_byte = either_abs[31:24];
      2'd1: coarse_d.lead_byte = either_abs[23:16];
      2'd2: coarse_d.lead_byte = either_abs[15:8];
      default: coarse_d.lead_byte = either_abs[7:0];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_q <= '0;
    end else begin
      coarse_q <= coarse_d;
    end
  end

  // Normalize by bits and load the CORDIC
  vector_t load_d;
  vector_t load_q;
  logic [2:0] fine;
  logic [NormWidth-1:0] re_norm;
  logic [NormWidth-1:0] im_norm;
  cordic_t y_magnitude;

  always_comb begin
    fine = 3'd7;
    for (int unsigned b = 0; b < 8; b++) begin
      if (coarse_q.lead_byte[b]) begin
        fine = 3'(7 - b);
      end
    end

    re_norm = NormWidth'((coarse_q.re_shifted << fine) >> (SumWidth - NormWidth));
    im_norm = NormWidth'((coarse_q.im_shifted << fine) >> (SumWidth - NormWidth));
    y_magnitude = cordic_t'({im_norm, GuardBits'(0)});

    load_d.ctl = coarse_q.ctl;
    load_d.done = 1'b1;
    load_d.zero = coarse_q.zero;
    load_d.axis = coarse_q.im_zero;
    load_d.re_neg = coarse_q.re_neg;
    load_d.lz = {coarse_q.coarse, fine};
    load_d.x = cordic_t'({re_norm, GuardBits'(0)});
    load_d.y = coarse_q.y_neg ? -y_magnitude : y_magnitude;
    load_d.angle = coarse_q.re_neg ? AnglePi : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      load_q <= load_d;
    end
  end

  // Vectoring CORDIC
  vector_t cordic_out;

  jd_demod_cordic #(
      .Stages(Stages)
  ) u_cordic (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .vector_i(load_q),
      .vector_o(cordic_out)
  );

  // The residual y of the last micro-rotation is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  vector_t vector_out;
  /* verilator lint_on UNUSEDSIGNAL */
  assign vector_out = cordic_out;

  // Round the step and scale out the CORDIC gain
  gain_t gain_d;
  gain_t gain_q;
  logic [AngleWidth-1:0] angle_rounded;
  logic [MagFullWidth-1:0] x_final;

  always_comb begin
    angle_rounded = vector_out.angle + StepRound;
    x_final = $unsigned(vector_out.x[MagFullWidth-1:0]);

    gain_d.ctl = vector_out.ctl;
    gain_d.ctl.valid = vector_out.ctl.valid & vector_out.done;
    gain_d.zero = vector_out.zero;
    gain_d.lz = vector_out.lz;
    gain_d.gain_high = x_final * GainInverse[GainWidth-1:8];
    gain_d.gain_low = x_final * GainInverse[7:0];

    // Take the real axis exactly, so a step of +pi or -pi never depends on the CORDIC residual
    if (vector_out.zero) begin
      gain_d.step = '0;
    end else if (vector_out.axis) begin
      gain_d.step = vector_out.re_neg ? StepPi : '0;
    end else begin
      gain_d.step = StepWidth'(angle_rounded >> (AngleWidth - StepWidth));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else begin
      gain_q <= gain_d;
    end
  end

  // Sum the gain partial products
  scaled_t scaled_d;
  scaled_t scaled_q;

  always_comb begin
    scaled_d.ctl = gain_q.ctl;
    scaled_d.zero = gain_q.zero;
    scaled_d.lz = gain_q.lz;
    scaled_d.step = gain_q.step;
    scaled_d.mag_full = MagFullWidth'(({gain_q.gain_high, 8'b0} + ScaledWidth'(gain_q.gain_low))
        >> GainWidth);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_q <= '0;
    end else begin
      scaled_q <= scaled_d;
    end
  end

  // Normalize the magnitude
  mag_t mag_d;
  mag_t mag_q;

  always_comb begin
    mag_d.ctl  = scaled_q.ctl;
    mag_d.zero = scaled_q.zero;
    mag_d.step = scaled_q.step;
    if (scaled_q.zero) begin
      mag_d.mag = '0;
      mag_d.mag_exp = '0;
    end else if (scaled_q.mag_full[22]) begin
      mag_d.mag = scaled_q.mag_full[22-:MagWidth];
      mag_d.mag_exp = 5'd17 - scaled_q.lz;
    end else if (scaled_q.mag_full[21]) begin
      mag_d.mag = scaled_q.mag_full[21-:MagWidth];
      mag_d.mag_exp = 5'd16 - scaled_q.lz;
    end else begin
      mag_d.mag = scaled_q.mag_full[20-:MagWidth];
      mag_d.mag_exp = 5'd15 - scaled_q.lz;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_q <= '0;
    end else begin
      mag_q <= mag_d;
    end
  end

  `JD_DEMOD_ASSERT(
      a_mag_in_range,
      scaled_q.ctl.valid && !scaled_q.zero |-> !scaled_q.mag_full[23] && scaled_q.mag_full[22:20] != '0)

  // Latch the fading threshold with the pulse's first bin
  logic [31:0] fade_thresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fade_thresh_q <= '0;
    end else if (mag_q.ctl.valid && mag_q.ctl.sop) begin
      fade_thresh_q <= ring_i[mag_q.ctl.ring_idx].cfg.fade_thresh;
    end
  end

  // Scale the magnitude by its exponent
  level_t level_d;
  level_t level_q;

  always_comb begin
    level_d.ctl = mag_q.ctl;
    level_d.zero = mag_q.zero;
    level_d.step = mag_q.step;
    level_d.mag = mag_q.mag;
    level_d.mag_exp = mag_q.mag_exp;
    level_d.level = CompareWidth'(mag_q.mag) << {~mag_q.mag_exp[ExpWidth-1], mag_q.mag_exp[ExpWidth-2:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  // Compare with the threshold in two halves
  compare_t compare_d;
  compare_t compare_q;
  logic [CompareWidth-1:0] thresh_level;

  always_comb begin
    thresh_level = {fade_thresh_q, MagWidth'(0)};
    compare_d.ctl = level_q.ctl;
    compare_d.zero = level_q.zero;
    compare_d.step = level_q.step;
    compare_d.mag = level_q.mag;
    compare_d.mag_exp = level_q.mag_exp;
    compare_d.high_less = level_q.level[CompareWidth-1-:CompareHalf]
        < thresh_level[CompareWidth-1-:CompareHalf];
    compare_d.high_equal = level_q.level[CompareWidth-1-:CompareHalf]
        == thresh_level[CompareWidth-1-:CompareHalf];
    compare_d.low_less = level_q.level[CompareHalf-1:0] < thresh_level[CompareHalf-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q <= '0;
    end else begin
      compare_q <= compare_d;
    end
  end

  // Decide fading and fetch the parked fields
  fade_t fade_d;
  fade_t fade_q;
  held_t held_q;

  always_comb begin
    fade_d.ctl = compare_q.ctl;
    fade_d.faded = compare_q.zero | compare_q.high_less
        | (compare_q.high_equal & compare_q.low_less);
    fade_d.step = compare_q.step;
    fade_d.mag = compare_q.mag;
    fade_d.mag_exp = compare_q.mag_exp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fade_q <= '0;
    end else begin
      fade_q <= fade_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_q.ctl.valid) begin
      held_q <= held_mem[compare_q.ctl.entry[StoreBits-1:0]];
    end
  end

  // Latch the pulse tag with the pulse's first bin
  tag_t tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (compare_q.ctl.valid && compare_q.ctl.sop) begin
      tag_q <= ring_i[compare_q.ctl.ring_idx].seq[TagWidth-1:0];
    end
  end

  // Accumulate the phase and build the new record
  demod_bin_t dm_d;
  demod_events_t events_d;
  logic hit;
  logic [StepWidth-1:0] step_applied;

  always_comb begin
    hit = (held_q.status == REC_HIT);
    step_applied = (hit && !fade_q.faded) ? fade_q.step : '0;

    dm_d.hdr = held_q.hdr;
    dm_d.hdr.valid = fade_q.ctl.valid;
    dm_d.ovr = held_q.ovr;
    dm_d.status = held_q.status;
    dm_d.faded = hit & fade_q.faded;
    dm_d.step = $signed(step_applied);
    dm_d.phase = hit ? held_q.phase + {{(PhaseWidth - StepWidth){step_applied[StepWidth-1]}},
        step_applied} : '0;
    dm_d.mag = hit ? fade_q.mag : '0;
    dm_d.mag_exp = hit ? fade_q.mag_exp : '0;

    dm_d.record.prev_x = held_q.x;
    dm_d.record.prev_y = held_q.y;
    dm_d.record.phase = dm_d.phase;
    if (hit) begin
      dm_d.record.hp = held_q.hp;
    end else begin
      dm_d.record.hp = '0;
    end
    dm_d.record.tag = tag_q;
    dm_d.record.reinit = ~hit;
    dm_d.record.faded = dm_d.faded;

    events_d.fade = fade_q.ctl.valid & hit & fade_q.faded;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dm_o <= '0;
      demod_events_o <= '0;
    end else begin
      dm_o <= dm_d;
      demod_events_o <= events_d;
    end
  end

`ifndef SYNTHESIS
  // Track pulse framing for the stream checks
  logic in_pulse_q;
  bin_t in_next_q;
  logic out_pulse_q;
  bin_t out_next_q;
  logic [HeldIdxWidth:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pulse_q  <= 1'b0;
      in_next_q   <= '0;
      out_pulse_q <= 1'b0;
      out_next_q  <= '0;
      in_flight_q <= '0;
    end else begin
      if (dc_i.hdr.valid) begin
        in_pulse_q <= !dc_i.hdr.eop;
        in_next_q  <= dc_i.hdr.bin + 1'b1;
      end
      if (dm_o.hdr.valid) begin
        out_pulse_q <= !dm_o.hdr.eop;
        out_next_q  <= dm_o.hdr.bin + 1'b1;
      end
      in_flight_q <= in_flight_q + (HeldIdxWidth + 1)'(meet_bin.hdr.valid)
          - (HeldIdxWidth + 1)'(compare_q.ctl.valid);
    end
  end
`endif

  // Input stream
  `JD_DEMOD_ASSERT(a_in_spaced, dc_i.hdr.valid |=> !dc_i.hdr.valid)
  `JD_DEMOD_ASSERT(a_in_sop_once, dc_i.hdr.valid && dc_i.hdr.sop |-> !in_pulse_q)
  `JD_DEMOD_ASSERT(a_in_sop_first, dc_i.hdr.valid && dc_i.hdr.sop |-> dc_i.hdr.bin == '0)
  `JD_DEMOD_ASSERT(a_in_in_pulse, dc_i.hdr.valid && !dc_i.hdr.sop |-> in_pulse_q)
  `JD_DEMOD_ASSERT(a_in_ascending, dc_i.hdr.valid && !dc_i.hdr.sop |-> dc_i.hdr.bin == in_next_q)

  // Record response at the fixed latency
  `JD_DEMOD_ASSERT(a_rsp_on_time, rec_req_o.valid |-> ##RecReadLatency rec_rsp_i.valid)
  `JD_DEMOD_ASSERT(a_rsp_requested, rec_rsp_i.valid |-> $past(rec_req_o.valid, RecReadLatency))

  // Parked fields stay within the store
  `JD_DEMOD_ASSERT(a_held_depth, in_flight_q <= (HeldIdxWidth + 1)'(StoreDepth))

  // Output stream
  `JD_DEMOD_ASSERT(a_out_spaced, dm_o.hdr.valid |=> !dm_o.hdr.valid)
  `JD_DEMOD_ASSERT(a_out_sop_once, dm_o.hdr.valid && dm_o.hdr.sop |-> !out_pulse_q)
  `JD_DEMOD_ASSERT(a_out_ascending,
                   dm_o.hdr.valid && !dm_o.hdr.sop |-> out_pulse_q && dm_o.hdr.bin == out_next_q)
  `JD_DEMOD_ASSERT(a_out_normalized, dm_o.hdr.valid && dm_o.mag != '0 |-> dm_o.mag[MagWidth-1])

endmodule
// verilator lint_on SYNCASYNCNET

`undef JD_DEMOD_ASSERT
