// Streamer harness subordinate rules

module jd_stream_formal_axi #(
    parameter int CountWidth   = 7,
    parameter int PayloadWidth = 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  jd_pkg::axi_req_t                            axi_req_i,
    input  logic                                        ar_ready_i,
    input  logic                                        aw_ready_i,
    input  logic                                        w_ready_i,
    input  logic                                        r_valid_i,
    input  logic             [                     1:0] r_resp_i,
    input  logic             [        PayloadWidth-1:0] r_payload_i,
    input  logic             [jd_pkg::AxiDataWidth-1:0] r_data_i,
    input  logic                                        b_valid_i,
    input  logic             [                     1:0] b_resp_i,
    output jd_pkg::axi_rsp_t                            axi_rsp_o,
    output logic             [          CountWidth-1:0] reads_accepted_o,
    output logic             [          CountWidth-1:0] reads_done_o,
    output logic             [                     3:0] r_beat_o,
    output logic             [          CountWidth-1:0] writes_accepted_o,
    output logic             [          CountWidth-1:0] b_done_o
);

  localparam int BurstBeats = 16;

  logic [CountWidth-1:0] reads_accepted_q;
  logic [CountWidth-1:0] reads_done_q;
  logic [3:0] r_beat_q;
  logic [CountWidth-1:0] writes_accepted_q;
  logic [CountWidth-1:0] w_last_q;
  logic [CountWidth-1:0] b_done_q;
  logic r_wait_q;
  logic b_wait_q;
  logic [1:0] r_resp_q;
  logic [PayloadWidth-1:0] r_payload_q;
  logic [1:0] b_resp_q;

  // Drive the response channels, with RLAST on every sixteenth beat
  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.ar_ready = ar_ready_i;
    axi_rsp_o.aw_ready = aw_ready_i;
    axi_rsp_o.w_ready = w_ready_i;
    axi_rsp_o.r_valid = r_valid_i;
    axi_rsp_o.r_resp = r_resp_i;
    axi_rsp_o.r_data = r_data_i;
    axi_rsp_o.r_last = r_beat_q == 4'(BurstBeats - 1);
    axi_rsp_o.b_valid = b_valid_i;
    axi_rsp_o.b_resp = b_resp_i;
  end

  // Count handshakes and remember a waiting response
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reads_accepted_q <= '0;
      reads_done_q <= '0;
      r_beat_q <= '0;
      writes_accepted_q <= '0;
      w_last_q <= '0;
      b_done_q <= '0;
      r_wait_q <= 1'b0;
      b_wait_q <= 1'b0;
    end else begin
      if (axi_req_i.ar_valid && ar_ready_i) reads_accepted_q <= reads_accepted_q + 1'b1;
      if (r_valid_i && axi_req_i.r_ready) begin
        r_beat_q <= r_beat_q + 1'b1;
        if (r_beat_q == 4'(BurstBeats - 1)) reads_done_q <= reads_done_q + 1'b1;
      end
      if (axi_req_i.aw_valid && aw_ready_i) writes_accepted_q <= writes_accepted_q + 1'b1;
      if (axi_req_i.w_valid && w_ready_i && axi_req_i.w.last) w_last_q <= w_last_q + 1'b1;
      if (b_valid_i && axi_req_i.b_ready) b_done_q <= b_done_q + 1'b1;
      r_wait_q <= r_valid_i && !axi_req_i.r_ready;
      b_wait_q <= b_valid_i && !axi_req_i.b_ready;
    end
    r_resp_q <= r_resp_i;
    r_payload_q <= r_payload_i;
    b_resp_q <= b_resp_i;
  end

  // Keep the subordinate within AXI4: R and B only for accepted requests, held until taken
  always_comb begin
    if (rst_ni) begin
      if (r_valid_i) assume (reads_accepted_q != reads_done_q);
      if (r_wait_q) assume (r_valid_i && r_resp_i == r_resp_q && r_payload_i == r_payload_q);
      if (b_valid_i) assume (writes_accepted_q != b_done_q && w_last_q != b_done_q);
      if (b_wait_q) assume (b_valid_i && b_resp_i == b_resp_q);
    end else begin
      assume (!r_valid_i && !b_valid_i);
    end
  end

  assign reads_accepted_o = reads_accepted_q;
  assign reads_done_o = reads_done_q;
  assign r_beat_o = r_beat_q;
  assign writes_accepted_o = writes_accepted_q;
  assign b_done_o = b_done_q;

endmodule
