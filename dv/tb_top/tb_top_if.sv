// Clock and reset of the top-level testbench

interface tb_top_if;
  logic clk;
  logic rst_n;
endinterface
