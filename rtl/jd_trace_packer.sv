// Trace packer

module jd_trace_packer (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  jd_pkg::gauge_bin_t     gf_i,
    input  jd_pkg::pulse_counts_t  pulse_counts_i,
    input  jd_pkg::ring_t          ring_i,
    input  jd_pkg::launch_desc_t   launch_desc_i,
    input  jd_pkg::cap_desc_t      cap_desc_i,
    output jd_pkg::axis_t          axis_o,
    input  logic                   axis_ready_i,
    output jd_pkg::packer_events_t packer_events_o,
    output logic                   idle_o
);

  // Placeholder body until the unit lands
  assign axis_o = '0;
  assign packer_events_o = '0;
  assign idle_o = 1'b1;

endmodule
