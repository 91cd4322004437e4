// Servo integrator and DAC word

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_servo_word (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          active_i,
    input  jd_pkg::servo_op_e                             op_i,
    input  logic signed       [jd_pkg::ServoErrWidth-1:0] e16_i,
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

  // Pair difference and operand stages
  logic [1:0] freq_q;
  logic [1:0] loop_q;
  logic signed [DiffWidth-1:0] diff_q;
  logic signed [DiffWidth-1:0] diff_minus_q;
  logic signed [DiffWidth-1:0] diff_plus_q;
  logic signed [DiffWidth-1:0] diff_keep_q;
  logic diff_high_q;
  logic diff_low_q;
  logic signed [DiffWidth-1:0] diff_sel;
  logic signed [31:0] e32_a_q;
  logic signed [31:0] e32_b_q;
  logic signed [DiffWidth-1:0] half_span;
  logic signed [DiffWidth-1:0] full_span;

  logic mul_valid_q;
  logic mul_freq_q;
  logic signed [31:0] operand_q;
  logic [15:0] gain_i_q;
  logic [4:0] shift_i_q;
  logic [15:0] gain_p_q;
  logic [4:0] shift_p_q;
  logic [4:0] kind_q;

  logic integ_valid;
  logic signed [37:0] integ_term;
  logic prop_valid;
  logic signed [37:0] prop_term;

  // Integrator and word stages
  logic [3:0] stage_q;
  logic [3:0] stage_freq_q;
  logic signed [SumWidth-1:0] sum_q;
  logic signed [37:0] prop1_q;
  logic signed [37:0] prop2_q;
  logic signed [SumWidth-1:0] word_sum_q;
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

  // Take the pair difference
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
      loop_q <= '0;
      diff_q <= '0;
      diff_minus_q <= '0;
      diff_plus_q <= '0;
      diff_keep_q <= '0;
      diff_high_q <= 1'b0;
      diff_low_q <= 1'b0;
      e32_a_q <= '0;
      e32_b_q <= '0;
    end else if (!active_i) begin
      freq_q <= '0;
      loop_q <= '0;
    end else begin
      freq_q <= {freq_q[0], op_i == WORD_FREQ};
      loop_q <= {loop_q[0], op_i == WORD_LOOP};
      diff_q <= DiffWidth'(e16_i) - DiffWidth'(first_i);
      e32_a_q <= e32_i;

      // Wrap it into one interval
      diff_high_q <= diff_q >= half_span;
      diff_low_q <= diff_q < -half_span;
      diff_minus_q <= diff_q - full_span;
      diff_plus_q <= diff_q + full_span;
      diff_keep_q <= diff_q;
      e32_b_q <= e32_a_q;
    end
  end

  always_comb begin
    if (diff_high_q) begin
      diff_sel = diff_minus_q;
    end else if (diff_low_q) begin
      diff_sel = diff_plus_q;
    end else begin
      diff_sel = diff_keep_q;
    end
  end

  // Load the multipliers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_freq_q <= 1'b0;
      operand_q <= '0;
      gain_i_q <= '0;
      shift_i_q <= '0;
      gain_p_q <= '0;
      shift_p_q <= '0;
    end else begin
      mul_valid_q <= active_i && (freq_q[1] || loop_q[1]);
      mul_freq_q  <= freq_q[1];
      if (freq_q[1]) begin
        if (diff_sel > DiffWidth'(32'sh7FFF_FFFF)) begin
          operand_q <= 32'sh7FFF_FFFF;
        end else if (diff_sel < DiffWidth'(32'sh8000_0000)) begin
          operand_q <= 32'sh8000_0000;
        end else begin
          operand_q <= diff_sel[31:0];
        end
        gain_i_q  <= freq_gain_i;
        shift_i_q <= freq_shift_i;
        gain_p_q  <= '0;
        shift_p_q <= '0;
      end else begin
        operand_q <= e32_b_q;
        gain_i_q  <= ki_i;
        shift_i_q <= ki_shift_i;
        gain_p_q  <= kp_i;
        shift_p_q <= kp_shift_i;
      end
    end
  end

  jd_servo_mul u_integ_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(!active_i),
      .valid_i(mul_valid_q),
      .gain_i(gain_i_q),
      .shift_i(shift_i_q),
      .value_i(operand_q),
      .valid_o(integ_valid),
      .product_o(integ_term)
  );

  jd_servo_mul u_prop_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(!active_i),
      .valid_i(mul_valid_q),
      .gain_i(gain_p_q),
      .shift_i(shift_p_q),
      .value_i(operand_q),
      .valid_o(prop_valid),
      .product_o(prop_term)
  );

  // Carry the pair flag alongside the multipliers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= '0;
    end else begin
      kind_q <= {kind_q[3:0], mul_freq_q};
    end
  end

  assign word_floor = word_sum_q >>> 16;

  // Update the integrator, then form the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stage_freq_q <= '0;
      sum_q <= '0;
      prop1_q <= '0;
      prop2_q <= '0;
      word_sum_q <= '0;
      integ_q <= '0;
      word_q <= MidScale;
      pending_q <= 1'b0;
    end else if (!active_i) begin
      stage_q   <= '0;
      pending_q <= 1'b0;
    end else begin
      stage_q <= {stage_q[2:0], integ_valid};
      stage_freq_q <= {stage_freq_q[2:0], kind_q[4]};
      sum_q <= $signed({12'd0, integ_q}) - (SumWidth'(integ_term) <<< TermShift);
      prop1_q <= prop_term;
      prop2_q <= prop1_q;
      word_sum_q <= $signed({12'd0, integ_q}) - (SumWidth'(prop2_q) <<< TermShift);

      // Clamp the integrator
      if (stage_q[0]) begin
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

  assign unused = ^{prop_valid, avg_q[15:0]};

  // Invariants
  `JD_WORD_ASSERT(a_avg_range, avg_q <= AvgMax)
  `JD_WORD_ASSERT(a_products_paired, integ_valid == prop_valid)
  `JD_WORD_ASSERT(a_hold_idle, op_i == WORD_HOLD |-> stage_q == '0 && !integ_valid)
  `JD_WORD_ASSERT(a_seed_idle, op_i == WORD_SEED |-> stage_q == '0 && !integ_valid)
  `JD_WORD_ASSERT(a_loop_word_only_active, loop_write |-> active_i)

  `undef JD_WORD_ASSERT

endmodule
