// Pulse compressor

module jd_pulse_compress (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  jd_pkg::launch_regs_t                launch_regs_i,
    input  jd_pkg::ring_t                       ring_i,
    input  jd_pkg::dc_bin_t                     dc_i,
    input  logic                                dc_unsettled_i,
    input  jd_pkg::h_wr_t                       h_wr_i,
    output jd_pkg::dc_bin_t                     pc_o,
    output logic            [jd_pkg::CompSets-1:0] comp_busy_o,
    output jd_pkg::comp_events_t                comp_events_o,
    output logic                                idle_o
);

  assign pc_o = dc_i;
  assign comp_busy_o = '0;
  assign comp_events_o = '0;
  assign idle_o = 1'b1;

endmodule
