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

  localparam int unsigned HalfWidth = 16;
  localparam int unsigned FullWidth = 48;
  localparam int unsigned OutWidth = 38;
  localparam int unsigned Latency = 7;
  localparam logic signed [FullWidth-1:0] OutMax = 48'sh001F_FFFF_FFFF;
  localparam logic signed [FullWidth-1:0] OutMin = -48'sh0020_0000_0000;

  logic [Latency-2:0] valid_q;
  logic [3:0][4:0] shift_q;
  logic [HalfWidth-1:0] gain_q;
  logic signed [HalfWidth:0] half_q;
  logic [HalfWidth-1:0] upper_q;
  logic signed [2*HalfWidth+1:0] half_product;
  logic signed [31:0] product_q;
  logic [31:0] low_q;
  logic unused;
  logic signed [FullWidth-1:0] full_q;
  logic signed [FullWidth-1:0] shifted_q;
  logic round_q;
  logic signed [FullWidth-1:0] rounded_q;

  // Multiply one 16-bit half per cycle, the unsigned low half first. The high product fits 32
  // bits because the gain is below 2^16, so its top bits are dropped.
  assign half_product = half_q * $signed({1'b0, gain_q});
  assign unused = ^half_product[2*HalfWidth+1:32];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      shift_q <= '0;
      gain_q <= '0;
      half_q <= '0;
      upper_q <= '0;
      product_q <= '0;
      low_q <= '0;
      full_q <= '0;
      shifted_q <= '0;
      round_q <= 1'b0;
      rounded_q <= '0;
    end else begin
      valid_q <= flush_i ? '0 : {valid_q[Latency-3:0], valid_i};
      shift_q <= {shift_q[2:0], shift_i};

      // Load the low half, then the high half
      if (valid_i) begin
        gain_q  <= gain_i;
        half_q  <= {1'b0, value_i[HalfWidth-1:0]};
        upper_q <= value_i[31:HalfWidth];
      end else begin
        half_q <= {upper_q[HalfWidth-1], upper_q};
      end
      product_q <= half_product[31:0];
      low_q <= product_q;

      // Sum the partial products
      full_q <= {product_q + $signed({16'd0, low_q[31:16]}), low_q[15:0]};

      // Shift and keep the rounding bit
      shifted_q <= full_q >>> shift_q[3];
      round_q <= (shift_q[3] != '0) && full_q[6'(shift_q[3])-6'd1];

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
      valid_o <= valid_q[Latency-2] && !flush_i;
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
  `JD_MUL_ASSERT(a_request_spacing, valid_i |=> !valid_i)
  `JD_MUL_ASSERT(a_in_step, valid_o |-> $past(valid_i, Latency))
  `JD_MUL_ASSERT(a_zero_gain, valid_o && $past(gain_i, Latency) == '0 |-> product_o == '0)

  `undef JD_MUL_ASSERT

endmodule
