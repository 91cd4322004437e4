// Registered adder tree

module jd_dc_tree #(
    parameter  int unsigned Inputs   = 4,
    parameter  int unsigned InWidth  = 16,
    localparam int unsigned Levels   = $clog2(Inputs),
    localparam int unsigned OutWidth = InWidth + Levels
) (
    input  logic                                    clk_i,
    input  logic signed [  Inputs-1:0][InWidth-1:0] in_i,
    output logic signed [OutWidth-1:0]              sum_o
);

  localparam int unsigned Width = 1 << Levels;

  logic signed [OutWidth-1:0] leaf[Width];
  logic signed [OutWidth-1:0] node_q[1:Width-1];

  // Sign-extend the inputs and pad with zeros
  always_comb begin
    for (int j = 0; j < Width; j++) begin
      leaf[j] = '0;
    end
    for (int j = 0; j < Inputs; j++) begin
      leaf[j] = OutWidth'($signed(in_i[j]));
    end
  end

  // Add pairs, one register per level, node 1 is the root
  always_ff @(posedge clk_i) begin
    for (int j = 1; j < Width; j++) begin
      if (2 * j >= Width) begin
        node_q[j] <= leaf[2*j-Width] + leaf[2*j+1-Width];
      end else begin
        node_q[j] <= node_q[2*j] + node_q[2*j+1];
      end
    end
  end

  assign sum_o = node_q[1];

endmodule
