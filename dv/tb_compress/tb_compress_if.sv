// Pulse compressor testbench interface

interface tb_compress_if (
    input logic clk
);

  // Start reset high so that the bench drops it at time 0 as a falling edge
  logic                                        rst_n = 1'b1;
  jd_pkg::launch_regs_t                        launch_regs;
  jd_pkg::ring_t                               ring;
  jd_pkg::dc_bin_t                             dc;
  logic                                        dc_unsettled;
  jd_pkg::h_wr_t                               h_wr;
  jd_pkg::dc_bin_t                             pc;
  logic                 [jd_pkg::CompSets-1:0] comp_busy;
  jd_pkg::comp_events_t                        events;
  logic                                        idle;

endinterface
