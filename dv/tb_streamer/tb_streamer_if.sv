// State streamer testbench interface

interface tb_streamer_if (
    input logic clk
);

  // Start reset high so that the bench drops it at time 0 as a falling edge. A reset held low from
  // time 0 has no edge, and the flops keep their random initial values until the first clock edge.
  logic                   rst_n = 1'b1;
  logic                   enable;
  jd_pkg::ring_t          ring;
  jd_pkg::rec_req_t       rec_req;
  jd_pkg::rec_rsp_t       rec_rsp;
  jd_pkg::rec_wr_t        rec_wr;
  jd_pkg::axi_req_t       axi_req;
  jd_pkg::axi_rsp_t       axi_rsp;
  jd_pkg::stream_events_t events;
  logic                   idle;

endinterface
