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

  // Add four nodes per stage and pass the root through the remaining stages. Synthesis maps
  // each four-input sum to carry-save adders and one carry-propagate add, which keeps the
  // latency of a binary tree with about a third of its carry-propagate adds.
  localparam int unsigned Radix = 4;

  function automatic int unsigned nodes_after(input int unsigned stage);
    int unsigned count;
    count = Inputs;
    for (int level = 0; level <= stage; level++) begin
      count = (count + Radix - 1) / Radix;
    end
    return count;
  endfunction

  logic signed [Inputs-1:0][OutWidth-1:0] leaf;
  logic signed [OutWidth-1:0] node[Levels][Inputs];
  logic signed [OutWidth-1:0] node_q[Levels][Inputs];

  // Sign-extend the inputs
  for (genvar j = 0; j < Inputs; j++) begin : g_leaf
    assign leaf[j] = OutWidth'($signed(in_i[j]));
  end

  // Sum groups of inputs, then groups of nodes
  always_comb begin
    for (int stage = 0; stage < Levels; stage++) begin
      for (int j = 0; j < Inputs; j++) begin
        node[stage][j] = '0;
      end
    end
    for (int j = 0; j < Inputs; j++) begin
      node[0][j/Radix] = node[0][j/Radix] + leaf[j];
    end
    for (int stage = 1; stage < Levels; stage++) begin
      for (int j = 0; j < nodes_after(stage - 1); j++) begin
        node[stage][j/Radix] = node[stage][j/Radix] + node_q[stage-1][j];
      end
    end
  end

  // Register every stage
  always_ff @(posedge clk_i) begin
    node_q <= node;
  end

  assign sum_o = node_q[Levels-1][0];

endmodule
