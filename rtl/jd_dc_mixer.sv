// NCO and mixer

`ifndef SYNTHESIS
`define JD_DC_MIX_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_DC_MIX_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_dc_mixer
  import jd_pkg::*;
  import jd_dc_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  adc_beat_t                                adc_i,
    input  ring_t                                    ring_i,
    output mix_cplx_t [AdcLanes-1:0]                 mix_x_o,
    output mix_cplx_t [AdcLanes-1:0]                 mix_y_o,
    output dc_tag_t                                  tag_o,
    output logic      [AdcLanes-1:0][PhaseWidth-1:0] phase_o
);

  localparam logic [PhaseWidth-1:0] NominalIncrement = 32'h3000_0000;
  localparam int unsigned Latency = 6;
  localparam int unsigned QuarterBits = NcoAddrWidth - 2;

  logic first_q;
  logic sop_prev_q;
  ring_idx_t ring_prev_q;
  logic [PhaseWidth-1:0] inc_q;
  logic [PhaseWidth-1:0] inc;
  logic [SettleWidth-1:0] settle_count_q;
  logic [SettleWidth-1:0] settle_count;
  logic unsettled;
  logic slot_unsettled_q;
  logic [PhaseWidth-1:0] acc_q;
  logic [AdcLanes-1:0][PhaseWidth-1:0] phase_q;

  logic [AdcLanes-1:0][QuarterBits-1:0] sin_addr;
  logic [AdcLanes-1:0][QuarterBits-1:0] cos_addr;
  logic [AdcLanes-1:0][SineWidth-2:0] sin_mag;
  logic [AdcLanes-1:0][SineWidth-2:0] cos_mag;
  logic [AdcLanes-1:0][SineWidth-2:0] sin_mag_q;
  logic [AdcLanes-1:0][SineWidth-2:0] cos_mag_q;
  logic [AdcLanes-1:0] sin_neg_q;
  logic [AdcLanes-1:0] cos_neg_q;
  logic signed [AdcLanes-1:0][SineWidth-1:0] cos_q;
  logic signed [AdcLanes-1:0][SineWidth-1:0] minus_sin_q;

  logic signed [AdcLanes-1:0][SampleWidth-1:0] x_q[3];
  logic signed [AdcLanes-1:0][SampleWidth-1:0] y_q[3];
  dc_tag_t tag_q[Latency];

  // Hold off the range checks until the pipeline holds converter data only
`ifndef SYNTHESIS
  logic [5:0] settle_q;
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q  <= '0;
      settled_q <= 1'b0;
    end else if (!settled_q) begin
      settle_q  <= settle_q + 1'b1;
      settled_q <= &settle_q;
    end
  end
`endif

  // Track the slot phase and the pulse edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      sop_prev_q <= 1'b0;
      ring_prev_q <= '0;
    end else begin
      first_q <= !first_q;
      sop_prev_q <= adc_i.side.sop;
      ring_prev_q <= adc_i.side.ring_idx;
    end
  end

  // Pick the increment when a new pulse is announced and again at its bin 0
  always_comb begin
    inc = inc_q;
    if ((adc_i.side.sop && !sop_prev_q)
        || (!adc_i.side.win && adc_i.side.ring_idx != ring_prev_q)) begin
      inc = ring_i[adc_i.side.ring_idx].cfg.nco_inc;
    end
  end

  // Count the cycles since the increment last changed. A bin is unsettled while its oldest
  // filter sample, FilterReach cycles before its slot start, precedes the change.
  assign settle_count = (inc != inc_q) ? '0 : settle_count_q;
  assign unsettled = first_q ? (settle_count < SettleWidth'(FilterReach)) : slot_unsettled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_count_q   <= SettleWidth'(FilterReach);
      slot_unsettled_q <= 1'b0;
    end else begin
      if (settle_count < SettleWidth'(FilterReach)) begin
        settle_count_q <= settle_count + 1'b1;
      end else begin
        settle_count_q <= settle_count;
      end
      slot_unsettled_q <= unsettled;
    end
  end

  // Advance the phase accumulator by two samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q   <= NominalIncrement;
      acc_q   <= '0;
      phase_q <= '0;
    end else begin
      inc_q <= inc;
      acc_q <= acc_q + {inc[PhaseWidth-2:0], 1'b0};
      phase_q[0] <= acc_q;
      phase_q[1] <= acc_q + inc;
    end
  end

  // Fold the phase onto the quarter wave
  for (genvar lane = 0; lane < AdcLanes; lane++) begin : g_lane
    logic [NcoAddrWidth-1:0] index;
    logic [ QuarterBits-1:0] invert;

    assign index = phase_q[lane][PhaseWidth-1-:NcoAddrWidth];
    assign invert = ~index[QuarterBits-1:0];
    assign sin_addr[lane] = index[QuarterBits] ? invert : index[QuarterBits-1:0];
    assign cos_addr[lane] = index[QuarterBits] ? index[QuarterBits-1:0] : invert;

    jd_dc_sine_table u_sin (
        .addr_i (sin_addr[lane]),
        .value_o(sin_mag[lane])
    );

    jd_dc_sine_table u_cos (
        .addr_i (cos_addr[lane]),
        .value_o(cos_mag[lane])
    );

    // Register the table outputs and their signs
    always_ff @(posedge clk_i) begin
      sin_mag_q[lane] <= sin_mag[lane];
      cos_mag_q[lane] <= cos_mag[lane];
      sin_neg_q[lane] <= index[NcoAddrWidth-1];
      cos_neg_q[lane] <= index[NcoAddrWidth-1] ^ index[NcoAddrWidth-2];
    end

    // Apply the signs, the quadrature term is -sin
    always_ff @(posedge clk_i) begin
      cos_q[lane] <= cos_neg_q[lane] ? -$signed(
          {1'b0, cos_mag_q[lane]}
      ) : $signed(
          {1'b0, cos_mag_q[lane]}
      );
      minus_sin_q[lane] <= sin_neg_q[lane] ? $signed(
          {1'b0, sin_mag_q[lane]}
      ) : -$signed(
          {1'b0, sin_mag_q[lane]}
      );
    end

    // Mix both channels
    for (genvar part = 0; part < 4; part++) begin : g_mix
      logic signed [SampleWidth-1:0] sample;
      logic signed [SineWidth-1:0] carrier;
      logic signed [SampleWidth+SineWidth-1:0] product;
      logic signed [SampleWidth+SineWidth-1:0] rounded;
      mix_t mix_q;

      assign sample  = (part < 2) ? x_q[2][lane] : y_q[2][lane];
      assign carrier = (part % 2 == 1) ? minus_sin_q[lane] : cos_q[lane];

      jd_dc_mul #(
          .AWidth(SampleWidth),
          .BWidth(SineWidth)
      ) u_mul (
          .clk_i(clk_i),
          .a_i  (sample),
          .b_i  (carrier),
          .p_o  (product)
      );

      // Round half up, the result always fits
      assign rounded = (product + (1 <<< (MixShift - 1))) >>> MixShift;

      always_ff @(posedge clk_i) begin
        mix_q <= rounded[MixWidth-1:0];
      end

      `JD_DC_MIX_ASSERT(
          in_range_a,
          settled_q |-> rounded == (SampleWidth + SineWidth)'($signed(rounded[MixWidth-1:0])))

      if (part == 0) begin : g_xi
        assign mix_x_o[lane].i = mix_q;
      end else if (part == 1) begin : g_xq
        assign mix_x_o[lane].q = mix_q;
      end else if (part == 2) begin : g_yi
        assign mix_y_o[lane].i = mix_q;
      end else begin : g_yq
        assign mix_y_o[lane].q = mix_q;
      end
    end
  end

  // Carry the samples to the multipliers
  always_ff @(posedge clk_i) begin
    x_q[0] <= adc_i.x;
    y_q[0] <= adc_i.y;
    for (int stage = 1; stage < 3; stage++) begin
      x_q[stage] <= x_q[stage-1];
      y_q[stage] <= y_q[stage-1];
    end
  end

  // Carry the sideband alongside
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Latency; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0] <= '{first: first_q, unsettled: unsettled, ovr: adc_i.ovr, side: adc_i.side};
      for (int stage = 1; stage < Latency; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign tag_o   = tag_q[Latency-1];
  assign phase_o = phase_q;

  // Assertions
  `JD_DC_MIX_ASSERT(sop_on_slot_start_a, (adc_i.side.sop && !sop_prev_q) |-> first_q)
  `JD_DC_MIX_ASSERT(window_on_slots_a, (adc_i.side.win && !first_q) |-> tag_q[0].side.win)

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_DC_MIX_ASSERT
