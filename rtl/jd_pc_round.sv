// Compressor output rounding

module jd_pc_round
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input  logic     clk_i,
    input  logic     en_i,
    input  inv_out_t value_i,
    output iq_t      value_o,
    output logic     sat_o
);

  localparam int unsigned Frac = jd_pc_pkg::InvFrac;
  localparam int unsigned WholeWidth = jd_pc_pkg::InvOutWidth - Frac;
  localparam int unsigned RoundWidth = WholeWidth + 1;
  localparam logic signed [IqWidth-1:0] OutMax = {1'b0, {(IqWidth - 1) {1'b1}}};
  localparam logic signed [IqWidth-1:0] OutMin = -OutMax;

  logic signed [WholeWidth-1:0] whole;
  logic guard;
  logic sticky;
  logic signed [RoundWidth-1:0] rounded_q;
  iq_t value_q;
  logic sat_q;

  // Round half to even
  assign whole  = value_i[jd_pc_pkg::InvOutWidth-1:Frac];
  assign guard  = value_i[Frac-1];
  assign sticky = |value_i[Frac-2:0];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      rounded_q <= RoundWidth'(whole) + RoundWidth'(guard && (sticky || whole[0]));
    end
  end

  // Clamp symmetrically
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (rounded_q > RoundWidth'(OutMax)) begin
        value_q <= OutMax;
        sat_q   <= 1'b1;
      end else if (rounded_q < RoundWidth'(OutMin)) begin
        value_q <= OutMin;
        sat_q   <= 1'b1;
      end else begin
        value_q <= IqWidth'(rounded_q);
        sat_q   <= 1'b0;
      end
    end
  end

  assign value_o = value_q;
  assign sat_o   = sat_q;

endmodule
