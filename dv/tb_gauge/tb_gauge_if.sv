// Gauge testbench clock and reset

interface tb_gauge_if;
  logic clk;
  logic rst_n;
  logic axis_valid;
endinterface
