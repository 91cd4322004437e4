// Streamer harness bench: reset, gauge delay, subordinate rules and the device

module jd_stream_formal_bench #(
    parameter int Slots        = 4,
    parameter int WriteBursts  = 2,
    parameter int MaxWrites    = 4,
    parameter int MapRamWords  = 64,
    parameter int GaugeDelay   = 10,
    parameter bit TagByRing    = 1'b0,
    parameter int CountWidth   = 7,
    parameter int PayloadWidth = 1
) (
    input  logic                                              clk_i,
    input  logic                                              reset_i,
    input  logic                                              enable_i,
    input  jd_pkg::ring_t                                     ring_i,
    input  jd_pkg::rec_req_t                                  req_i,
    input  logic                                              ar_ready_i,
    input  logic                                              aw_ready_i,
    input  logic                                              w_ready_i,
    input  logic                                              r_valid_i,
    input  logic                   [                     1:0] r_resp_i,
    input  logic                   [        PayloadWidth-1:0] r_payload_i,
    input  logic                   [jd_pkg::AxiDataWidth-1:0] r_data_i,
    input  logic                                              b_valid_i,
    input  logic                   [                     1:0] b_resp_i,
    output logic                                              rst_no,
    output jd_pkg::rec_wr_t                                   wr_o,
    output jd_pkg::axi_req_t                                  axi_req_o,
    output jd_pkg::rec_rsp_t                                  rsp_o,
    output jd_pkg::stream_events_t                            events_o,
    output logic                                              idle_o,
    output logic                   [          CountWidth-1:0] reads_accepted_o,
    output logic                   [          CountWidth-1:0] reads_done_o,
    output logic                   [                     3:0] r_beat_o,
    output logic                   [          CountWidth-1:0] writes_accepted_o,
    output logic                   [          CountWidth-1:0] b_done_o
);

  import jd_pkg::*;

  // Hold reset for the first three cycles and in every cycle with reset_i high. The AXI
  // subordinate and the gauge delay line are reset with the device.
  logic [1:0] reset_count_q = '0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 2'd1;
  end

  assign rst_ni = (reset_count_q == 2'd3) && !reset_i;
  assign rst_no = rst_ni;

  // Return each bin's record a fixed delay after its request, tagged with its ring entry if asked
  rec_req_t [GaugeDelay-1:0] delay_q;
  rec_wr_t wr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) delay_q <= '0;
    else delay_q <= {delay_q[GaugeDelay-2:0], req_i};
  end

  always_comb begin
    wr = '0;
    wr.valid = delay_q[GaugeDelay-1].valid;
    wr.sop = delay_q[GaugeDelay-1].sop;
    wr.eop = delay_q[GaugeDelay-1].eop;
    wr.ring_idx = delay_q[GaugeDelay-1].ring_idx;
    wr.bin = delay_q[GaugeDelay-1].bin;
    if (TagByRing) wr.record.tag = tag_t'(delay_q[GaugeDelay-1].ring_idx);
  end

  // Subordinate within AXI4
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  jd_stream_formal_axi #(
      .CountWidth  (CountWidth),
      .PayloadWidth(PayloadWidth)
  ) u_axi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .axi_req_i        (axi_req),
      .ar_ready_i       (ar_ready_i),
      .aw_ready_i       (aw_ready_i),
      .w_ready_i        (w_ready_i),
      .r_valid_i        (r_valid_i),
      .r_resp_i         (r_resp_i),
      .r_payload_i      (r_payload_i),
      .r_data_i         (r_data_i),
      .b_valid_i        (b_valid_i),
      .b_resp_i         (b_resp_i),
      .axi_rsp_o        (axi_rsp),
      .reads_accepted_o (reads_accepted_o),
      .reads_done_o     (reads_done_o),
      .r_beat_o         (r_beat_o),
      .writes_accepted_o(writes_accepted_o),
      .b_done_o         (b_done_o)
  );

  // Device under proof
  jd_state_streamer #(
      .Slots      (Slots),
      .WriteBursts(WriteBursts),
      .MaxWrites  (MaxWrites),
      .MapRamWords(MapRamWords)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .ring_i(ring_i),
      .rec_req_i(req_i),
      .rec_rsp_o(rsp_o),
      .rec_wr_i(wr),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .stream_events_o(events_o),
      .idle_o(idle_o)
  );

  assign wr_o = wr;
  assign axi_req_o = axi_req;

endmodule
