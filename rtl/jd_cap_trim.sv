// Converter sample trim

module jd_cap_trim
  import jd_pkg::*;
(
    input  logic                        clk_i,
    input  logic signed [ AdcWidth-1:0] code_i,
    input  logic signed [TrimWidth-1:0] offset_i,
    input  logic        [TrimWidth-1:0] gain_i,
    output logic signed [TrimWidth-1:0] sample_o,
    output logic                        ovr_o
);

  localparam int unsigned SumWidth = TrimWidth + 1;
  localparam int unsigned LowBits = 8;
  localparam int unsigned PartWidth = SumWidth + LowBits + 1;
  localparam int unsigned ProductWidth = SumWidth + TrimWidth + 1;
  localparam int unsigned GainShift = 14;
  localparam int unsigned RoundedWidth = ProductWidth - GainShift + 1;
  localparam logic signed [AdcWidth-1:0] CodeMax = {1'b0, {(AdcWidth - 1) {1'b1}}};
  localparam logic signed [AdcWidth-1:0] CodeMin = {1'b1, {(AdcWidth - 1) {1'b0}}};
  localparam logic signed [TrimWidth-1:0] TrimMax = {1'b0, {(TrimWidth - 1) {1'b1}}};
  localparam logic signed [TrimWidth-1:0] TrimMin = {1'b1, {(TrimWidth - 1) {1'b0}}};

  logic signed [SumWidth-1:0] sum_q;
  logic signed [PartWidth-1:0] high_q;
  logic signed [PartWidth-1:0] low_q;
  logic signed [ProductWidth-1:0] product_q;
  logic [2:0] code_ovr_q;
  logic signed [RoundedWidth-1:0] rounded;
  logic signed [TrimWidth-1:0] sample_q;
  logic ovr_q;

  // Scale the code to trimmed LSBs and add the offset
  always_ff @(posedge clk_i) begin
    sum_q <= SumWidth'($signed({code_i, 2'b00})) + SumWidth'(offset_i);
    code_ovr_q[0] <= (code_i == CodeMax) || (code_i == CodeMin);
  end

  // Multiply by the gain in two byte halves
  always_ff @(posedge clk_i) begin
    high_q <= sum_q * $signed({1'b0, gain_i[TrimWidth-1:LowBits]});
    low_q <= sum_q * $signed({1'b0, gain_i[LowBits-1:0]});
    code_ovr_q[1] <= code_ovr_q[0];
  end

  always_ff @(posedge clk_i) begin
    product_q <= $signed({high_q, {LowBits{1'b0}}}) + ProductWidth'(low_q);
    code_ovr_q[2] <= code_ovr_q[1];
  end

  // Round half up and saturate
  assign rounded = RoundedWidth'(product_q >>> GainShift) + RoundedWidth'(product_q[GainShift-1]);

  always_ff @(posedge clk_i) begin
    if (rounded > RoundedWidth'(TrimMax)) begin
      sample_q <= TrimMax;
      ovr_q <= 1'b1;
    end else if (rounded < RoundedWidth'(TrimMin)) begin
      sample_q <= TrimMin;
      ovr_q <= 1'b1;
    end else begin
      sample_q <= TrimWidth'(rounded);
      ovr_q <= code_ovr_q[2];
    end
  end

  assign sample_o = sample_q;
  assign ovr_o = ovr_q;

endmodule
