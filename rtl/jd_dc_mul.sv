// Two-stage signed multiplier

module jd_dc_mul #(
    parameter  int unsigned AWidth = 18,
    parameter  int unsigned BWidth = 16,
    localparam int unsigned PWidth = AWidth + BWidth
) (
    input  logic                     clk_i,
    input  logic signed [AWidth-1:0] a_i,
    input  logic signed [BWidth-1:0] b_i,
    output logic signed [PWidth-1:0] p_o
);

  localparam int unsigned LowBits = 8;
  localparam int unsigned HighBits = BWidth - LowBits;

  logic signed [AWidth+LowBits:0] low_q;
  logic signed [AWidth+HighBits-1:0] high_q;
  logic signed [PWidth-1:0] product_q;

  // Split b into a signed high part and an unsigned low byte
  always_ff @(posedge clk_i) begin
    low_q  <= a_i * $signed({1'b0, b_i[LowBits-1:0]});
    high_q <= a_i * $signed(b_i[BWidth-1:LowBits]);
  end

  // Combine the partial products
  always_ff @(posedge clk_i) begin
    product_q <= $signed({high_q, {LowBits{1'b0}}}) + PWidth'(low_q);
  end

  assign p_o = product_q;

endmodule
