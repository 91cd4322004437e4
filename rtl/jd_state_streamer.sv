// State streamer

module jd_state_streamer (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   enable_i,
    input  jd_pkg::ring_t          ring_i,
    input  jd_pkg::rec_req_t       rec_req_i,
    output jd_pkg::rec_rsp_t       rec_rsp_o,
    input  jd_pkg::rec_wr_t        rec_wr_i,
    output jd_pkg::axi_req_t       axi_req_o,
    input  jd_pkg::axi_rsp_t       axi_rsp_i,
    output jd_pkg::stream_events_t stream_events_o,
    output logic                   idle_o
);

  // Placeholder body until the unit lands
  assign rec_rsp_o = '0;
  assign axi_req_o = '0;
  assign stream_events_o = '0;
  assign idle_o = 1'b1;

endmodule
