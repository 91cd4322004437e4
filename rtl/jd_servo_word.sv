// Servo integrator and DAC word

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_servo_word (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          active_i,
    input  logic                                          edge_valid_i,
    input  logic signed       [jd_pkg::ServoErrWidth-1:0] edge_e16_i,
    input  logic signed       [                     31:0] edge_e32_i,
    input  jd_pkg::servo_op_e                             op_i,
    input  logic signed       [jd_pkg::ServoErrWidth-1:0] first_i,
    input  logic signed       [                     31:0] e32_i,
    input  logic              [      jd_pkg::NsWidth-1:0] interval_i,
    input  logic              [                     15:0] kp_i,
    input  logic              [                      4:0] kp_shift_i,
    input  logic              [                     15:0] ki_i,
    input  logic              [                      4:0] ki_shift_i,
    input  logic              [                     15:0] freq_gain_i,
    input  logic              [                      4:0] freq_shift_i,
    input  logic              [                      3:0] avg_log2_i,
    input  logic                                          manual_write_i,
    input  logic              [     jd_pkg::DacWidth-1:0] manual_word_i,
    input  logic                                          dac_busy_i,
    output logic                                          dac_write_o,
    output logic              [     jd_pkg::DacWidth-1:0] dac_word_o,
    output logic              [     jd_pkg::DacWidth-1:0] dac_avg_o
);

`ifndef SYNTHESIS
  `define JD_WORD_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_WORD_ASSERT(name, prop)
`endif

  import jd_pkg::*;

  localparam int unsigned DiffWidth = 48;
  localparam int unsigned IntegWidth = DacWidth + 16;
  localparam int unsigned SumWidth = 48;
  localparam int unsigned TermShift = 8;
  localparam logic [DacWidth-1:0] MidScale = DacWidth'(1 << (DacWidth - 1));
  localparam logic [IntegWidth-1:0] AvgMax = {{DacWidth{1'b1}}, 16'd0};

  // Operation tracks, bit n set n + 1 cycles after the operation
  localparam int unsigned TrackDepth = 8;
  localparam int unsigned PropReady = 5;
  localparam int unsigned IntegReady = 7;

  // Pair difference and operand stages
  logic [TrackDepth-1:0] freq_q;
  logic [TrackDepth-1:0] loop_q;
  logic signed [DiffWidth-1:0] diff_q;
  logic signed [DiffWidth-1:0] diff_wrap_q;
  logic signed [DiffWidth-1:0] diff_keep_q;
  logic diff_high_q;
  logic diff_low_q;
  logic signed [DiffWidth-1:0] diff_sel;
  logic signed [31:0] diff_sat;
  logic signed [31:0] e32_a_q;
  logic signed [DiffWidth-1:0] half_span;
  logic signed [DiffWidth-1:0] full_span;

  // Shared gain multiplier
  logic prop_request;
  logic integ_request;
  logic mul_valid;
  logic [15:0] mul_gain;
  logic [4:0] mul_shift;
  logic signed [31:0] mul_value;
  logic product_valid;
  logic signed [37:0] product;
  logic integ_valid;
  logic signed [37:0] prop_q;

  // Integrator and word stages
  logic [3:0] stage_q;
  logic [3:0] stage_freq_q;
  logic signed [SumWidth-1:0] sum_q;
  logic integ_up_q;
  logic integ_down_q;
  logic signed [37:0] sum_term;
  logic word_high_q;
  logic word_low_q;
  logic windup;
  logic [IntegWidth-1:0] integ_q;
  logic [DacWidth-1:0] word_q;
  logic pending_q;
  logic [DacWidth-1:0] last_q;
  logic signed [SumWidth-1:0] word_floor;

  // Average stages
  logic [1:0] avg_stage_q;
  logic signed [IntegWidth:0] avg_diff_q;
  logic signed [IntegWidth:0] avg_step_q;
  logic [IntegWidth-1:0] avg_q;

  logic loop_write;
  logic unused;

  assign half_span = DiffWidth'({interval_i, 15'd0});
  assign full_span = DiffWidth'({interval_i, 16'd0});

  // Take the pair difference from the timestamp before its operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
      loop_q <= '0;
      diff_q <= '0;
      diff_wrap_q <= '0;
      diff_keep_q <= '0;
      diff_high_q <= 1'b0;
      diff_low_q <= 1'b0;
      e32_a_q <= '0;
    end else if (!active_i) begin
      freq_q <= '0;
      loop_q <= '0;
    end else begin
      freq_q <= {freq_q[TrackDepth-2:0], op_i == WORD_FREQ};
      loop_q <= {loop_q[TrackDepth-2:0], op_i == WORD_LOOP};
      diff_q <= DiffWidth'(edge_e16_i) - DiffWidth'(first_i);
      e32_a_q <= e32_i;

      // Wrap it into one interval
      diff_high_q <= diff_q >= half_span;
      diff_low_q <= diff_q < -half_span;
      diff_wrap_q <= diff_q + (diff_q < 0 ? full_span : -full_span);
      diff_keep_q <= diff_q;
    end
  end

  // Wrap only when out of range. A positive difference can only be too high and a negative one
  // only too low, so one adder serves both directions.
  always_comb begin
    diff_sel = (diff_high_q || diff_low_q) ? diff_wrap_q : diff_keep_q;
    if (diff_sel > DiffWidth'(32'sh7FFF_FFFF)) begin
      diff_sat = 32'sh7FFF_FFFF;
    end else if (diff_sel < DiffWidth'(32'sh8000_0000)) begin
      diff_sat = 32'sh8000_0000;
    end else begin
      diff_sat = diff_sel[31:0];
    end
  end

  // Share one multiplier between the two terms. The proportional product is started for every
  // timestamp, one cycle before the state machine decides, and kept only for a loop update.
  // The integral or frequency product follows two cycles after the operation.
  assign prop_request = active_i && edge_valid_i;
  assign integ_request = freq_q[0] || loop_q[0];
  assign mul_valid = prop_request || integ_request;

  always_comb begin
    if (prop_request) begin
      mul_gain  = kp_i;
      mul_shift = kp_shift_i;
      mul_value = edge_e32_i;
    end else if (freq_q[0]) begin
      mul_gain  = freq_gain_i;
      mul_shift = freq_shift_i;
      mul_value = diff_sat;
    end else begin
      mul_gain  = ki_i;
      mul_shift = ki_shift_i;
      mul_value = e32_a_q;
    end
  end

  jd_servo_mul u_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(!active_i),
      .valid_i(mul_valid),
      .gain_i(mul_gain),
      .shift_i(mul_shift),
      .value_i(mul_value),
      .valid_o(product_valid),
      .product_o(product)
  );

  // Keep the proportional term, which is 0 in acquisition
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_q <= '0;
    end else if (loop_q[PropReady]) begin
      prop_q <= product;
    end else if (freq_q[PropReady]) begin
      prop_q <= '0;
    end
  end

  assign integ_valid = freq_q[IntegReady] || loop_q[IntegReady];

  assign word_floor = sum_q >>> 16;

  // Subtract one term from the integrator per cycle. sum_q holds I - 256·p of the integrator
  // before the update in cycle k + 8, I - 256·i in cycle k + 9 and the word sum of the new
  // integrator in cycle k + 11.
  assign sum_term = integ_valid ? product : prop_q;

  // Stop integrating toward a word limit that the proportional term alone reaches
  assign windup = (word_high_q && integ_up_q) || (word_low_q && integ_down_q);

  // Update the integrator, then form the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stage_freq_q <= '0;
      sum_q <= '0;
      integ_up_q <= 1'b0;
      integ_down_q <= 1'b0;
      word_high_q <= 1'b0;
      word_low_q <= 1'b0;
      integ_q <= '0;
      word_q <= MidScale;
      pending_q <= 1'b0;
    end else if (!active_i) begin
      stage_q   <= '0;
      pending_q <= 1'b0;
    end else begin
      stage_q <= {stage_q[2:0], integ_valid};
      stage_freq_q <= {stage_freq_q[2:0], freq_q[IntegReady]};
      sum_q <= $signed({12'd0, integ_q}) - (SumWidth'(sum_term) <<< TermShift);
      integ_up_q <= product < 0;
      integ_down_q <= product > 0;
      word_high_q <= sum_q > SumWidth'({IntegWidth{1'b1}});
      word_low_q <= sum_q < 0;

      // Clamp the integrator
      if (stage_q[0] && !windup) begin
        if (sum_q < 0) begin
          integ_q <= '0;
        end else if (sum_q > SumWidth'({IntegWidth{1'b1}})) begin
          integ_q <= '1;
        end else begin
          integ_q <= sum_q[IntegWidth-1:0];
        end
      end

      // Clamp the word and hold it for the DAC
      if (stage_q[2]) begin
        if (word_floor < 0) begin
          word_q <= '0;
        end else if (word_floor > SumWidth'({DacWidth{1'b1}})) begin
          word_q <= '1;
        end else begin
          word_q <= word_floor[DacWidth-1:0];
        end
        pending_q <= 1'b1;
      end else if (op_i == WORD_HOLD) begin
        word_q <= avg_q[IntegWidth-1:16];
        pending_q <= 1'b1;
      end else if (loop_write) begin
        pending_q <= 1'b0;
      end

      // Seed or hold the integrator
      if (op_i == WORD_SEED) begin
        integ_q <= {last_q, 16'd0};
      end else if (op_i == WORD_HOLD) begin
        integ_q <= avg_q;
      end
    end
  end

  // Average the words sent by the loop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_stage_q <= '0;
      avg_diff_q <= '0;
      avg_step_q <= '0;
      avg_q <= '0;
    end else if (!active_i) begin
      avg_stage_q <= '0;
    end else begin
      avg_stage_q <= {avg_stage_q[0], stage_q[3] && !stage_freq_q[3]};
      avg_diff_q  <= $signed({1'b0, word_q, 16'd0}) - $signed({1'b0, avg_q});
      avg_step_q  <= avg_diff_q >>> avg_log2_i;
      if (op_i == WORD_SEED) begin
        avg_q <= {last_q, 16'd0};
      end else if (stage_q[3] && stage_freq_q[3]) begin
        avg_q <= {word_q, 16'd0};
      end else if (avg_stage_q[1]) begin
        avg_q <= IntegWidth'($signed({1'b0, avg_q}) + avg_step_q);
      end
    end
  end

  // Share the DAC port with software
  assign loop_write  = active_i && pending_q && !dac_busy_i && !manual_write_i;
  assign dac_write_o = manual_write_i || loop_write;
  assign dac_word_o  = manual_write_i ? manual_word_i : word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= MidScale;
    end else if (dac_write_o && !dac_busy_i) begin
      last_q <= dac_word_o;
    end
  end

  assign dac_avg_o = avg_q[IntegWidth-1:16];

  assign unused = ^{avg_q[15:0]};

  // Invariants
  `JD_WORD_ASSERT(a_avg_range, avg_q <= AvgMax)
  `JD_WORD_ASSERT(a_products_in_step,
                  integ_valid || (loop_q[PropReady] && active_i) |-> product_valid)
  `JD_WORD_ASSERT(a_one_request, !(prop_request && integ_request))
  `JD_WORD_ASSERT(a_hold_idle, op_i == WORD_HOLD |-> stage_q == '0 && !integ_valid)
  `JD_WORD_ASSERT(a_seed_idle, op_i == WORD_SEED |-> stage_q == '0 && !integ_valid)
  `JD_WORD_ASSERT(a_loop_word_only_active, loop_write |-> active_i)
  `JD_WORD_ASSERT(a_windup_high, stage_q[0] && word_high_q && integ_up_q |=> integ_q == $past
                                 (integ_q))
  `JD_WORD_ASSERT(a_windup_low, stage_q[0] && word_low_q && integ_down_q |=> integ_q == $past
                                (integ_q))
  `JD_WORD_ASSERT(a_freq_no_windup, stage_q[0] && stage_freq_q[0] |-> !windup)

  `undef JD_WORD_ASSERT

endmodule
