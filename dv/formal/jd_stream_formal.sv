// State streamer formal harness

module jd_stream_formal (
    input logic                              clk_i,
    input logic                              ar_ready_i,
    input logic                              aw_ready_i,
    input logic                              w_ready_i,
    input logic                              r_valid_i,
    input logic [1:0]                        r_resp_i,
    input logic [jd_pkg::AxiDataWidth-1:0]   r_data_i,
    input logic                              b_valid_i,
    input logic [1:0]                        b_resp_i
);

  import jd_pkg::*;

  localparam int GaugeDelay = 40;
  localparam int MaxOutstanding = 32;
  localparam int BurstBeats = 16;

  // Hold reset for the first two cycles
  logic [1:0] reset_count = '0;
  logic rst_n;
  always_ff @(posedge clk_i) if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  assign rst_n = reset_count == 2'd3;

  // Two full-length pulses, the first one not reinitialized
  ring_t ring;
  always_comb begin
    ring = '0;
    for (int i = 0; i < RingDepth; i++) begin
      ring[i].valid = 1'b1;
      ring[i].seq = SeqWidth'(i);
      ring[i].cfg.win_length = len_t'(MaxBins);
      ring[i].cfg.win_offset = 22'd64;
      ring[i].cfg.state_base = '0;
    end
  end

  // Ask for one bin every two cycles
  logic phase_q;
  logic [BinWidth-1:0] bin_q;
  rec_req_t req;
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      bin_q <= '0;
    end else begin
      phase_q <= !phase_q;
      if (phase_q) bin_q <= bin_q + 1'b1;
    end
  end
  always_comb begin
    req = '0;
    req.valid = rst_n && !phase_q;
    req.sop = req.valid && bin_q == 0;
    req.bin = bin_q;
  end

  // Return each bin's record 40 cycles after its request
  rec_req_t delay_q[GaugeDelay];
  rec_wr_t wr;
  always_ff @(posedge clk_i) begin
    delay_q[0] <= rst_n ? req : '0;
    for (int i = 1; i < GaugeDelay; i++) delay_q[i] <= rst_n ? delay_q[i-1] : '0;
  end
  always_comb begin
    wr = '0;
    wr.valid = delay_q[GaugeDelay-1].valid;
    wr.sop = delay_q[GaugeDelay-1].sop;
    wr.bin = delay_q[GaugeDelay-1].bin;
  end

  // Subordinate responses, legal but otherwise free
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic [6:0] reads_accepted_q;
  logic [6:0] reads_done_q;
  logic [3:0] r_beat_q;
  logic [6:0] writes_accepted_q;
  logic [6:0] w_last_q;
  logic [6:0] b_done_q;
  logic r_wait_q;
  logic b_wait_q;
  logic [1:0] r_resp_q;
  logic [1:0] b_resp_q;

  always_comb begin
    axi_rsp = '0;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready = w_ready_i;
    axi_rsp.r_valid = r_valid_i;
    axi_rsp.r_resp = r_resp_i;
    axi_rsp.r_data = r_data_i;
    axi_rsp.r_last = r_beat_q == 4'(BurstBeats - 1);
    axi_rsp.b_valid = b_valid_i;
    axi_rsp.b_resp = b_resp_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      reads_accepted_q <= '0;
      reads_done_q <= '0;
      r_beat_q <= '0;
      writes_accepted_q <= '0;
      w_last_q <= '0;
      b_done_q <= '0;
      r_wait_q <= 1'b0;
      b_wait_q <= 1'b0;
    end else begin
      if (axi_req.ar_valid && ar_ready_i) reads_accepted_q <= reads_accepted_q + 1'b1;
      if (r_valid_i && axi_req.r_ready) begin
        r_beat_q <= r_beat_q + 1'b1;
        if (r_beat_q == 4'(BurstBeats - 1)) reads_done_q <= reads_done_q + 1'b1;
      end
      if (axi_req.aw_valid && aw_ready_i) writes_accepted_q <= writes_accepted_q + 1'b1;
      if (axi_req.w_valid && w_ready_i && axi_req.w.last) w_last_q <= w_last_q + 1'b1;
      if (b_valid_i && axi_req.b_ready) b_done_q <= b_done_q + 1'b1;
      r_wait_q <= r_valid_i && !axi_req.r_ready;
      b_wait_q <= b_valid_i && !axi_req.b_ready;
      r_resp_q <= r_resp_i;
      b_resp_q <= b_resp_i;
    end
  end

  // Keep the subordinate within AXI4
  always_comb begin
    if (rst_n) begin
      if (r_valid_i) assume (reads_accepted_q != reads_done_q);
      if (r_wait_q) assume (r_valid_i && r_resp_i == r_resp_q);
      if (b_valid_i) assume (writes_accepted_q != b_done_q && w_last_q != b_done_q);
      if (b_wait_q) assume (b_valid_i && b_resp_i == b_resp_q);
    end else begin
      assume (!r_valid_i && !b_valid_i);
    end
  end

  // Device under proof
  rec_rsp_t rsp;
  stream_events_t events;
  logic idle;

  jd_state_streamer u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .enable_i(1'b1),
      .ring_i(ring),
      .rec_req_i(req),
      .rec_rsp_o(rsp),
      .rec_wr_i(wr),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .stream_events_o(events),
      .idle_o(idle)
  );

  // Track requests, reads and writes for the properties
  logic ar_open_q;
  logic aw_open_q;
  logic [6:0] ar_raised_q;
  logic [BurstIndexWidth-1:0] ar_last_q;
  logic ar_any_q;
  logic [BurstIndexWidth-1:0] aw_last_q;
  logic aw_any_q;
  logic [BinWidth:0] wr_done_q;
  logic asked1_q;
  logic asked2_q;
  logic [BinWidth-1:0] asked1_bin_q;
  logic [BinWidth-1:0] asked2_bin_q;
  logic [RecReadLatency-1:0] req_hist_q;
  axi_ax_t ar_q;
  axi_ax_t aw_q;
  logic [BurstIndexWidth-1:0] ar_burst;
  logic [BurstIndexWidth-1:0] aw_burst;

  assign ar_burst = axi_req.ar.addr[9+:BurstIndexWidth];
  assign aw_burst = axi_req.aw.addr[9+:BurstIndexWidth];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ar_open_q <= 1'b0;
      aw_open_q <= 1'b0;
      ar_raised_q <= '0;
      ar_last_q <= '0;
      ar_any_q <= 1'b0;
      aw_last_q <= '0;
      aw_any_q <= 1'b0;
      wr_done_q <= '0;
      asked1_q <= 1'b0;
      asked2_q <= 1'b0;
      req_hist_q <= '0;
    end else begin
      ar_open_q <= axi_req.ar_valid && !ar_ready_i;
      aw_open_q <= axi_req.aw_valid && !aw_ready_i;
      ar_q <= axi_req.ar;
      aw_q <= axi_req.aw;
      if (axi_req.ar_valid && !ar_open_q) begin
        ar_raised_q <= ar_raised_q + 1'b1;
        ar_last_q <= ar_burst;
        ar_any_q <= 1'b1;
      end
      if (axi_req.aw_valid && !aw_open_q) begin
        aw_last_q <= aw_burst;
        aw_any_q <= 1'b1;
      end
      if (wr.valid) wr_done_q <= {1'b0, wr.bin} + 1'b1;
      if (req.valid) begin
        asked1_q <= 1'b1;
        asked1_bin_q <= req.bin;
      end
      asked2_q <= asked1_q;
      asked2_bin_q <= asked1_bin_q;
      req_hist_q <= {req_hist_q[RecReadLatency-2:0], req.valid};
    end
  end

  // Properties, all within the first pulse at this depth; a read may be raised one cycle after
  // its burst's first request, so only requests two cycles back make a burst too late
  always_comb begin
    if (rst_n) begin
      // Outstanding bounds
      assert (ar_raised_q - reads_done_q <= 7'(MaxOutstanding));
      assert (writes_accepted_q - b_done_q <= 7'(MaxOutstanding));

      // Requests held until accepted
      if (ar_open_q) assert (axi_req.ar_valid && axi_req.ar == ar_q);
      if (aw_open_q) assert (axi_req.aw_valid && axi_req.aw == aw_q);

      // Reads ascend and never cover a burst already being asked for
      if (axi_req.ar_valid && !ar_open_q) begin
        if (ar_any_q) assert (ar_burst > ar_last_q);
        assert (!asked2_q || {ar_burst, 5'b0} > asked2_bin_q);
      end

      // Writes ascend and follow their last record
      if (axi_req.aw_valid && !aw_open_q) begin
        if (aw_any_q) assert (aw_burst > aw_last_q);
        assert ({1'b0, aw_burst, 5'b0} + RecordsPerBurst <= wr_done_q);
      end

      // Fixed response latency
      assert (rsp.valid == req_hist_q[RecReadLatency-1]);

      // Deliberately false, to show that reads and writes take place within the depth
`ifdef SANITY_READS
      assert (ar_raised_q < 7'd2);
`endif
`ifdef SANITY_WRITES
      assert (writes_accepted_q == '0);
`endif
    end
  end

endmodule
