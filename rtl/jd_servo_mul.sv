// Servo gain multiply

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_servo_mul (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               valid_i,
    input  logic        [15:0] gain_i,
    input  logic        [ 4:0] shift_i,
    input  logic signed [31:0] value_i,
    output logic               valid_o,
    output logic signed [37:0] product_o
);

`ifndef SYNTHESIS
  `define JD_MUL_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_MUL_ASSERT(name, prop)
`endif

  localparam int unsigned FullWidth = 48;
  localparam int unsigned OutWidth = 38;
  localparam logic signed [FullWidth-1:0] OutMax = 48'sh001F_FFFF_FFFF;
  localparam logic signed [FullWidth-1:0] OutMin = -48'sh0020_0000_0000;

  logic [3:0] valid_q;
  logic [4:0] shift1_q;
  logic [4:0] shift2_q;
  logic [31:0] low_q;
  logic signed [31:0] high_q;
  logic signed [32:0] high;
  logic unused;
  logic signed [FullWidth-1:0] full_q;
  logic signed [FullWidth-1:0] shifted_q;
  logic round_q;
  logic signed [FullWidth-1:0] rounded_q;

  // Form two 16-bit partial products
  // The high product fits 32 bits because the gain is below 2^16, so its top bit is dropped.
  assign high   = $signed({1'b0, gain_i}) * $signed(value_i[31:16]);
  assign unused = high[32];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      shift1_q <= '0;
      shift2_q <= '0;
      low_q <= '0;
      high_q <= '0;
      full_q <= '0;
      shifted_q <= '0;
      round_q <= 1'b0;
      rounded_q <= '0;
    end else begin
      valid_q <= flush_i ? '0 : {valid_q[2:0], valid_i};
      shift1_q <= shift_i;
      shift2_q <= shift1_q;
      low_q <= gain_i * value_i[15:0];
      high_q <= high[31:0];

      // Sum the partial products
      full_q <= {high_q + $signed({16'd0, low_q[31:16]}), low_q[15:0]};

      // Shift and keep the rounding bit
      shifted_q <= full_q >>> shift2_q;
      round_q <= (shift2_q != '0) && full_q[6'(shift2_q)-6'd1];

      // Add the rounding bit
      rounded_q <= shifted_q + FullWidth'(round_q);
    end
  end

  // Saturate to the word range
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o   <= 1'b0;
      product_o <= '0;
    end else begin
      valid_o <= valid_q[3] && !flush_i;
      if (rounded_q > OutMax) begin
        product_o <= OutMax[OutWidth-1:0];
      end else if (rounded_q < OutMin) begin
        product_o <= OutMin[OutWidth-1:0];
      end else begin
        product_o <= rounded_q[OutWidth-1:0];
      end
    end
  end

  // Invariants
  `JD_MUL_ASSERT(a_in_step, valid_o |-> $past(valid_i, 5))
  `JD_MUL_ASSERT(a_zero_gain, valid_o && $past(gain_i, 5) == '0 |-> product_o == '0)

  `undef JD_MUL_ASSERT

endmodule
