// Chirp generator lane

`ifndef SYNTHESIS
`define JD_CHIRP_LANE_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_CHIRP_LANE_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_chirp_lane
  import jd_pkg::*;
  import jd_chirp_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  seed_t                         seed_i,
    input  split_t                        sweep_i,
    input  logic                          load_i,
    input  logic                          valid_i,
    input  logic                          flush_i,
    input  logic        [ PhaseWidth-1:0] nco_phase_i,
    input  logic        [DacAmpWidth-1:0] amplitude_i,
    output logic signed [AomDacWidth-1:0] sample_o
);

  localparam int unsigned NcoDelay = ChirpNcoLag - NcoPhaseLag - SumLead;
  localparam int unsigned ValidDepth = LoadLead - 2;
  localparam int unsigned QuarterBits = TurnWidth - 2;
  localparam int unsigned RoundedWidth = SampleProductWidth - LevelFracBits + 1;
  localparam logic signed [RoundedWidth-1:0] SampleMax = RoundedWidth'((1 << (AomDacWidth - 1)) - 1);

  typedef logic signed [AmpWidth-1:0] amp_t;
  typedef logic signed [LevelWidth-1:0] level_t;

  // Check the lags against the output pipeline
  if (ChirpNcoLag < NcoPhaseLag + SumLead + 1) begin : g_lag_check
    $error("jd_chirp_lane: the NCO phase arrives too late for the phase sum");
  end

  split_t phase_q;
  split_t step_q;
  logic phase_carry_q;
  logic step_carry_q;
  logic load_hi_q;

  logic [PhaseWidth-1:0] nco_q[NcoDelay];
  logic [TurnWidth-1:0] turn_q;

  logic [1:0] quadrant;
  logic [CosAddrWidth-1:0] address;
  logic [CosValueWidth-1:0] value;
  logic [SlopeWidth-1:0] slope;
  logic [CosValueWidth-1:0] value_q[3];
  logic [SlopeWidth-1:0] slope_q;
  logic signed [TableOffsetWidth-1:0] offset_q;
  logic [2:0] rising_q;
  logic [2:0] negative_q;
  logic signed [SlopeProductWidth-1:0] slope_product;

  level_t level;
  level_t level_q;
  logic [DacAmpWidth-1:0] amp_hold_q;
  amp_t amplitude;
  amp_t amp_q;
  logic signed [SampleProductWidth-1:0] sample_product;
  logic signed [RoundedWidth-1:0] rounded;

  logic [ValidDepth-1:0] valid_q;
  logic signed [AomDacWidth-1:0] sample_q;

  // Step the lower halves, or load them
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      phase_q.lo <= seed_i.phase.lo;
      step_q.lo  <= seed_i.step.lo;
    end else begin
      {phase_carry_q, phase_q.lo} <= {1'b0, phase_q.lo} + {1'b0, step_q.lo};
      {step_carry_q, step_q.lo}   <= {1'b0, step_q.lo} + {1'b0, sweep_i.lo};
    end
  end

  // Step the upper halves one cycle later with the carries of the lower ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_hi_q <= 1'b0;
    end else begin
      load_hi_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_hi_q) begin
      phase_q.hi <= seed_i.phase.hi;
      step_q.hi  <= seed_i.step.hi;
    end else begin
      phase_q.hi <= phase_q.hi + step_q.hi + HalfWidth'(phase_carry_q);
      step_q.hi  <= step_q.hi + sweep_i.hi + HalfWidth'(step_carry_q);
    end
  end

  // Delay the carrier phase to the phase sum
  always_ff @(posedge clk_i) begin
    nco_q[0] <= nco_phase_i;
    for (int stage = 1; stage < NcoDelay; stage++) begin
      nco_q[stage] <= nco_q[stage-1];
    end
  end

  // Add the chirp phase to the carrier phase
  always_ff @(posedge clk_i) begin
    turn_q <= phase_q.hi[HalfWidth-1-:TurnWidth] + nco_q[NcoDelay-1][PhaseWidth-1-:TurnWidth];
  end

  // Read the quarter wave, mirrored in the odd quadrants
  assign quadrant = turn_q[TurnWidth-1-:2];
  assign address = quadrant[0] ? ~turn_q[QuarterBits-1-:CosAddrWidth]
                               : turn_q[QuarterBits-1-:CosAddrWidth];

  jd_chirp_cos_table u_table (
      .addr_i (address),
      .value_o(value),
      .slope_o(slope)
  );

  // Register the entry, the offset from its centre and the quadrant's signs
  always_ff @(posedge clk_i) begin
    value_q[0] <= value;
    slope_q <= slope;
    offset_q <= {!turn_q[TableOffsetWidth-1], turn_q[TableOffsetWidth-2:0]};
    rising_q[0] <= quadrant[0];
    negative_q[0] <= quadrant[0] ^ quadrant[1];
    for (int stage = 1; stage < 3; stage++) begin
      value_q[stage] <= value_q[stage-1];
      rising_q[stage] <= rising_q[stage-1];
      negative_q[stage] <= negative_q[stage-1];
    end
  end

  // Correct the entry to first order
  jd_dc_mul #(
      .AWidth(SlopeWidth + 1),
      .BWidth(TableOffsetWidth)
  ) u_slope_mul (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, slope_q})),
      .b_i  (offset_q),
      .p_o  (slope_product)
  );

  always_comb begin
    level = level_t'({value_q[2], LevelShift'(0)});
    if (rising_q[2]) begin
      level = level + level_t'(slope_product >>> SlopeShift);
    end else begin
      level = level - level_t'(slope_product >>> SlopeShift);
    end
  end

  // Hold the amplitude from the load, so that the next launch cannot reach this pulse's last samples
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      amp_hold_q <= amplitude_i;
    end
  end

  // Give the amplitude the quadrant's sign
  assign amplitude = negative_q[2] ? -amp_t'(amp_hold_q) : amp_t'(amp_hold_q);

  always_ff @(posedge clk_i) begin
    level_q <= level;
    amp_q   <= amplitude;
  end

  // Scale by the amplitude
  jd_dc_mul #(
      .AWidth(LevelWidth),
      .BWidth(AmpWidth)
  ) u_amp_mul (
      .clk_i(clk_i),
      .a_i  (level_q),
      .b_i  (amp_q),
      .p_o  (sample_product)
  );

  // Round half up, the increment needs only the upper bits
  assign rounded = RoundedWidth'($signed(
      sample_product[SampleProductWidth-1:LevelFracBits]
  )) + RoundedWidth'(sample_product[LevelFracBits-1]);

  // Carry the sample flags and drop them on a cancel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ValidDepth-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else if (valid_q[ValidDepth-1]) begin
      sample_q <= AomDacWidth'(rounded);
    end else begin
      sample_q <= '0;
    end
  end

  assign sample_o = sample_q;

  // Assertions
  `JD_CHIRP_LANE_ASSERT(sample_in_range_a,
                        valid_q[ValidDepth-1] |-> (rounded <= SampleMax && rounded >= -SampleMax))
  `JD_CHIRP_LANE_ASSERT(load_outside_samples_a, load_i |-> !valid_i)

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_CHIRP_LANE_ASSERT
