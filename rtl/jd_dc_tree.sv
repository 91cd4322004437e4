// Registered adder tree

module jd_dc_tree #(
    parameter  int unsigned Inputs   = 4,
    parameter  int unsigned InWidth  = 16,
    parameter  int unsigned OutWidth = InWidth + $clog2(Inputs),
    localparam int unsigned Levels   = $clog2(Inputs)
) (
    input  logic                                    clk_i,
    input  logic signed [  Inputs-1:0][InWidth-1:0] in_i,
    output logic signed [OutWidth-1:0]              sum_o
);

  // Add four nodes per stage and pass the root through the remaining stages. Synthesis maps
  // each four-input sum to carry-save adders and one carry-propagate add, which keeps the
  // latency of a binary tree with about a third of its carry-propagate adds.
  localparam int unsigned Radix = 4;
  localparam int unsigned RadixBits = $clog2(Radix);

  function automatic int unsigned nodes_after(input int unsigned stage);
    int unsigned count;
    count = Inputs;
    for (int level = 0; level <= stage; level++) begin
      count = (count + Radix - 1) / Radix;
    end
    return count;
  endfunction

  // Grow each stage by the bits of its own fan-in, up to the output width
  function automatic int unsigned width_after(input int unsigned stage);
    int unsigned width;
    width = InWidth + RadixBits * (stage + 1);
    return (width < OutWidth) ? width : OutWidth;
  endfunction

  logic signed [OutWidth-1:0] node[Levels][Inputs];
  logic signed [OutWidth-1:0] node_q[Levels][Inputs];

  // Sum groups of inputs, then groups of nodes, each stage at its own width
  always_comb begin
    for (int stage = 0; stage < Levels; stage++) begin
      for (int j = 0; j < Inputs; j++) begin
        node[stage][j] = '0;
      end
    end
    for (int j = 0; j < Inputs; j++) begin
      node[0][j/Radix] = node[0][j/Radix] + OutWidth'($signed(in_i[j]));
    end
    for (int stage = 1; stage < Levels; stage++) begin
      for (int j = 0; j < nodes_after(stage - 1); j++) begin
        node[stage][j/Radix] = node[stage][j/Radix] + node_q[stage-1][j];
      end
    end
  end

  // Register every stage, keeping only the bits that its growth needs
  for (genvar stage = 0; stage < Levels; stage++) begin : g_stage
    localparam int unsigned Width = width_after(stage);

    for (genvar j = 0; j < Inputs; j++) begin : g_node
      logic signed [Width-1:0] value_q;

      always_ff @(posedge clk_i) begin
        value_q <= node[stage][j][Width-1:0];
      end

      if (Width < OutWidth) begin : g_extend
        assign node_q[stage][j] = OutWidth'(value_q);
      end else begin : g_full
        assign node_q[stage][j] = value_q;
      end
    end
  end

  assign sum_o = node_q[Levels-1][0];

endmodule
