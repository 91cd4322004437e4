// Gauge and high-pass filter

module jd_gauge_filter (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  jd_pkg::demod_bin_t    dm_i,
    input  jd_pkg::ring_t         ring_i,
    output jd_pkg::rec_wr_t       rec_wr_o,
    output jd_pkg::gauge_bin_t    gf_o,
    output jd_pkg::pulse_counts_t pulse_counts_o
);

  // Placeholder body until the unit lands
  assign rec_wr_o = '0;
  assign gf_o = '0;
  assign pulse_counts_o = '0;

endmodule
