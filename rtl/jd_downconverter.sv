// Downconverter

module jd_downconverter (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  jd_pkg::adc_beat_t   adc_i,
    input  jd_pkg::ring_t       ring_i,
    input  jd_pkg::coef_wr_t    coef_wr_i,
    output jd_pkg::dc_bin_t     dc_o
);

  // Placeholder body until the unit lands
  assign dc_o = '0;

endmodule
