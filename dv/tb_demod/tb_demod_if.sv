// Phase demodulator testbench interface

interface tb_demod_if (
    input logic clk
);

  logic                  rst_n;
  jd_pkg::dc_bin_t       dc;
  jd_pkg::ring_t         ring;
  jd_pkg::rec_req_t      rec_req;
  jd_pkg::rec_rsp_t      rec_rsp;
  jd_pkg::demod_bin_t    dm;
  jd_pkg::demod_events_t events;

endinterface
