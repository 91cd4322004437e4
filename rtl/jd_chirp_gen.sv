// Chirp generator

`ifndef SYNTHESIS
`define JD_CHIRP_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_CHIRP_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_chirp_gen (
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    input  jd_pkg::launch_regs_t                                                 launch_regs_i,
    input  jd_pkg::tb_regs_t                                                     tb_regs_i,
    input  jd_pkg::ring_t                                                        ring_i,
    input  jd_pkg::launch_t                                                      gen_launch_i,
    input  logic                                                                 gen_cancel_i,
    input  logic                 [jd_pkg::AdcLanes-1:0][ jd_pkg::PhaseWidth-1:0] nco_phase_i,
    output logic                 [jd_pkg::AdcLanes-1:0][jd_pkg::AomDacWidth-1:0] aom_dac_o
);

  import jd_pkg::*;
  import jd_chirp_pkg::*;

  localparam int unsigned LeadWidth = 10;
  localparam int unsigned WaitWidth = LeadWidth - 3;
  localparam int unsigned SpanWidth = ChirpBinsWidth + 4;
  localparam int unsigned SampleCountWidth = SpanWidth - 1;
  localparam int unsigned SetupCycles = 2;
  localparam int unsigned FactorWidth = 7;
  localparam int unsigned Products = 6;
  localparam int unsigned ProductWidth = 32 + FactorWidth;
  localparam int unsigned Seeds = 4;
  localparam logic [LeadWidth-1:0] LaunchLeadPositions = LeadWidth'(SerBins * LaunchLeadCycles);

  typedef logic signed [31:0] word_t;
  typedef logic signed [FactorWidth-1:0] factor_t;
  typedef logic signed [ChirpPhaseWidth-1:0] wide_t;

  // Products and seeds by name
  typedef enum int unsigned {
    F0_PLACE = 0,
    F0_PLACE4 = 1,
    RATE_PLACE_SQ = 2,
    RATE_PLACE4_SQ = 3,
    RATE_PLACE4 = 4,
    RATE_PLACE8 = 5
  } product_e;

  typedef enum int unsigned {
    EVEN_PHASE = 0,
    ODD_PHASE  = 1,
    EVEN_STEP  = 2,
    ODD_STEP   = 3
  } seed_e;

  gen_state_e state_q;
  logic accept;
  cfg_t entry;

  word_t f0_q;
  word_t rate_q;
  logic [1:0] place_q;
  logic [LeadWidth-1:0] lead_q;
  logic [SpanWidth-1:0] span_q;
  logic [DacAmpWidth-1:0] amp_q;

  logic [LeadWidth-1:0] start;
  logic [SampleCountWidth-1:0] count;
  logic [WaitWidth-1:0] wait_q;
  logic late_q;
  logic first_q;
  logic [SampleCountWidth-1:0] left_q;

  factor_t factor[Products];
  logic signed [ProductWidth-1:0] product[Products];
  wide_t term_a[Seeds];
  wide_t term_b[Seeds];
  logic [HalfWidth-1:0] seed_lo_q[Seeds];
  logic [Seeds-1:0] seed_carry_q;
  logic [HalfWidth-1:0] seed_hi_q[Seeds];
  seed_t even;
  seed_t odd;
  wide_t sweep_wide;
  split_t sweep;

  logic fire;
  logic [AdcLanes-1:0] load;
  logic [AdcLanes-1:0] valid;
  seed_t [AdcLanes-1:0] lane_seed;

  // Take a launch only when none is pending or sending
  assign accept = gen_launch_i.valid && state_q == GEN_IDLE;
  assign entry  = ring_i[gen_launch_i.ring_idx].cfg;

  // Latch the launch, its origin in port positions after this cycle and its length
  always_ff @(posedge clk_i) begin
    if (accept) begin
      if (launch_regs_i.launch_mode == LAUNCH_CHIRP) begin
        f0_q   <= entry.chirp_f0;
        rate_q <= entry.chirp_rate;
        span_q <= {entry.chirp_bins, 4'b0000};
      end else begin
        f0_q   <= '0;
        rate_q <= '0;
        span_q <= SpanWidth'(entry.gate_bins);
      end
      place_q <= 2'd0 - gen_launch_i.ser_bin[1:0] - tb_regs_i.ser_latency[1:0];
      lead_q <= LaunchLeadPositions + LeadWidth'(gen_launch_i.ser_bin)
          + LeadWidth'(tb_regs_i.ser_latency) - LeadWidth'({launch_regs_i.dac_latency, 2'b00});
      amp_q <= entry.dac_amp;
    end
  end

  // Round the origin up to the first lane position and count the samples
  assign start = lead_q + LeadWidth'(place_q);
  assign count = SampleCountWidth'((span_q + SpanWidth'(3) - SpanWidth'(place_q)) >> 2);

  // Count down to the load and then through the samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GEN_IDLE;
      wait_q  <= '0;
      late_q  <= 1'b0;
      first_q <= 1'b0;
      left_q  <= '0;
    end else if (accept) begin
      state_q <= GEN_SETUP;
    end else if (gen_cancel_i) begin
      state_q <= GEN_IDLE;
    end else begin
      case (state_q)
        GEN_SETUP: begin
          state_q <= GEN_WAIT;
          wait_q  <= start[LeadWidth-1:3] - WaitWidth'(LoadLead + SetupCycles);
          late_q  <= start[2];
          first_q <= 1'b1;
          left_q  <= count + SampleCountWidth'(start[2]);
        end
        GEN_WAIT: begin
          if (wait_q == '0) begin
            state_q <= GEN_RUN;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        GEN_RUN: begin
          first_q <= 1'b0;
          if (left_q <= SampleCountWidth'(2)) begin
            state_q <= GEN_IDLE;
            left_q  <= '0;
          end else begin
            left_q <= left_q - SampleCountWidth'(2);
          end
        end
        default: begin
          state_q <= GEN_IDLE;
        end
      endcase
    end
  end

  // Multiply the start offsets by the place of the origin in its first sample
  always_comb begin
    factor[F0_PLACE]    = factor_t'(place_q);
    factor[F0_PLACE4]   = factor_t'({1'b1, place_q});
    factor[RATE_PLACE4] = factor_t'({1'b1, place_q});
    factor[RATE_PLACE8] = factor_t'({2'b10, place_q});
    case (place_q)
      2'd0: begin
        factor[RATE_PLACE_SQ]  = factor_t'(0);
        factor[RATE_PLACE4_SQ] = factor_t'(16);
      end
      2'd1: begin
        factor[RATE_PLACE_SQ]  = factor_t'(1);
        factor[RATE_PLACE4_SQ] = factor_t'(25);
      end
      2'd2: begin
        factor[RATE_PLACE_SQ]  = factor_t'(4);
        factor[RATE_PLACE4_SQ] = factor_t'(36);
      end
      default: begin
        factor[RATE_PLACE_SQ]  = factor_t'(9);
        factor[RATE_PLACE4_SQ] = factor_t'(49);
      end
    endcase
  end

  for (genvar index = 0; index < Products; index++) begin : g_product
    jd_dc_mul #(
        .AWidth(32),
        .BWidth(FactorWidth)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  ((index < RATE_PLACE_SQ) ? f0_q : rate_q),
        .b_i  (factor[index]),
        .p_o  (product[index])
    );
  end

  // Form the phase of the first two samples and their steps in 2^-48 cycles
  always_comb begin
    term_a[EVEN_PHASE] = wide_t'(product[F0_PLACE]) <<< 14;
    term_b[EVEN_PHASE] = wide_t'(product[RATE_PLACE_SQ]) <<< 3;
    term_a[ODD_PHASE]  = wide_t'(product[F0_PLACE4]) <<< 14;
    term_b[ODD_PHASE]  = wide_t'(product[RATE_PLACE4_SQ]) <<< 3;
    term_a[EVEN_STEP]  = wide_t'(f0_q) <<< 17;
    term_b[EVEN_STEP]  = wide_t'(product[RATE_PLACE4]) <<< 7;
    term_a[ODD_STEP]   = wide_t'(f0_q) <<< 17;
    term_b[ODD_STEP]   = wide_t'(product[RATE_PLACE8]) <<< 7;
  end

  // Add the lower halves, then the upper halves with the carry. The operands hold still from
  // the launch to the next launch, so only the carry needs a register.
  always_ff @(posedge clk_i) begin
    for (int seed = 0; seed < Seeds; seed++) begin
      {seed_carry_q[seed], seed_lo_q[seed]} <= {1'b0, term_a[seed][HalfWidth-1:0]}
          + {1'b0, term_b[seed][HalfWidth-1:0]};
      seed_hi_q[seed] <= term_a[seed][ChirpPhaseWidth-1:HalfWidth]
          + term_b[seed][ChirpPhaseWidth-1:HalfWidth] + HalfWidth'(seed_carry_q[seed]);
    end
  end

  assign even = '{
          phase: '{hi: seed_hi_q[EVEN_PHASE], lo: seed_lo_q[EVEN_PHASE]},
          step: '{hi: seed_hi_q[EVEN_STEP], lo: seed_lo_q[EVEN_STEP]}
      };
  assign odd = '{
          phase: '{hi: seed_hi_q[ODD_PHASE], lo: seed_lo_q[ODD_PHASE]},
          step: '{hi: seed_hi_q[ODD_STEP], lo: seed_lo_q[ODD_STEP]}
      };
  assign sweep_wide = wide_t'(rate_q) <<< 10;
  assign sweep = split_t'(sweep_wide);

  // Load lane 1 with the first sample when the origin falls on it, and lane 0 a cycle later
  assign fire = state_q == GEN_WAIT && wait_q == '0;
  assign load[1] = fire;
  assign load[0] = late_q ? (state_q == GEN_RUN && first_q) : fire;
  assign lane_seed[0] = late_q ? odd : even;
  assign lane_seed[1] = late_q ? even : odd;

  // Mark the lanes that hold a sample of the pulse
  assign valid[0] = state_q == GEN_RUN && left_q != '0 && !(first_q && late_q);
  assign valid[1] = state_q == GEN_RUN && left_q >= SampleCountWidth'(2);

  for (genvar lane = 0; lane < AdcLanes; lane++) begin : g_lane
    logic signed [AomDacWidth-1:0] sample;

    jd_chirp_lane u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .seed_i     (lane_seed[lane]),
        .sweep_i    (sweep),
        .load_i     (load[lane]),
        .valid_i    (valid[lane]),
        .flush_i    (gen_cancel_i),
        .nco_phase_i(nco_phase_i[lane]),
        .amplitude_i(amp_q),
        .sample_o   (sample)
    );

    assign aom_dac_o[lane] = sample;
  end

  // Sink the fields this unit does not need
  logic unused_fields;

  assign unused_fields = ^{entry, tb_regs_i, ring_i};

  // Assertions
  `JD_CHIRP_ASSERT(no_overlap_a, gen_launch_i.valid |-> state_q == GEN_IDLE)
  `JD_CHIRP_ASSERT(origin_on_lane_a, state_q == GEN_SETUP |-> start[1:0] == '0)
  `JD_CHIRP_ASSERT(
      origin_in_reach_a,
      state_q == GEN_SETUP |-> start[LeadWidth-1:3] >= WaitWidth'(LoadLead + SetupCycles))
  `JD_CHIRP_ASSERT(cancel_silences_a, gen_cancel_i |-> ##2 aom_dac_o == '0)
  `JD_CHIRP_ASSERT(
      idle_after_run_a,
      (state_q == GEN_RUN && left_q <= SampleCountWidth'(2) && !accept && !gen_cancel_i) |=> state_q == GEN_IDLE)

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_CHIRP_ASSERT
