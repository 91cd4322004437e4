// Phase demodulator

module jd_phase_demod (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  jd_pkg::dc_bin_t       dc_i,
    input  jd_pkg::ring_t         ring_i,
    output jd_pkg::rec_req_t      rec_req_o,
    input  jd_pkg::rec_rsp_t      rec_rsp_i,
    output jd_pkg::demod_bin_t    dm_o,
    output jd_pkg::demod_events_t demod_events_o
);

  // Placeholder body until the unit lands
  assign rec_req_o = '0;
  assign dm_o = '0;
  assign demod_events_o = '0;

endmodule
