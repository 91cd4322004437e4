// Phase demodulator testbench interface

interface tb_demod_if (
    input logic clk
);

  // Start reset high so that the bench drops it at time 0 as a falling edge. A reset held low from
  // time 0 has no edge, and the flops keep their random initial values until the first clock edge.
  logic                  rst_n = 1'b1;
  jd_pkg::dc_bin_t       dc;
  jd_pkg::ring_t         ring;
  jd_pkg::rec_req_t      rec_req;
  jd_pkg::rec_rsp_t      rec_rsp;
  jd_pkg::demod_bin_t    dm;
  jd_pkg::demod_events_t events;

endinterface
