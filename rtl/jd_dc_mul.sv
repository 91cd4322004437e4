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

  logic [PWidth-1:0] sum;
  logic [PWidth-1:0] carry;
  logic [PWidth-1:0] product_q;

  // Keep the product in carry-save form for one stage
  jd_dc_mul_csa #(
      .AWidth(AWidth),
      .BWidth(BWidth)
  ) u_csa (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .a_i    (a_i),
      .b_i    (b_i),
      .sum_o  (sum),
      .carry_o(carry)
  );

  always_ff @(posedge clk_i) begin
    product_q <= sum + carry;
  end

  assign p_o = product_q;

endmodule
