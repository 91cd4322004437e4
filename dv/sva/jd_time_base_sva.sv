// Time base port assertions

module jd_time_base_sva (
    input logic          clk_i,
    input logic          rst_ni,
    input jd_pkg::tai_t  time_o,
    input jd_pkg::step_t step_o
);

  import jd_pkg::*;

  localparam int unsigned StepNotice = 7;

  // Nanoseconds below one second
  a_tb_ns_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) time_o.ns < NsWidth'(NsPerSecond))
  else $error("%m: a_tb_ns_range");

  // Time never decreases, except in the cycle that a step notice names and at the seconds wrap
  // verilog_format: off
  a_tb_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) && !$past(step_o.valid, StepNotice) &&
      !(($past(time_o.sec) == '1) && (time_o.sec == '0)) |-> (time_o >= $past(time_o)))
  else $error("%m: a_tb_forward");
  // verilog_format: on

endmodule

bind jd_time_base jd_time_base_sva u_time_base_sva (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .time_o(time_o),
    .step_o(step_o)
);
