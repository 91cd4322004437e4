// State streamer formal harness

module jd_stream_formal (
    input logic       clk_i,
    input logic       ar_ready_i,
    input logic       aw_ready_i,
    input logic       w_ready_i,
    input logic       r_valid_i,
    input logic [1:0] r_resp_i,
    input logic       b_valid_i,
    input logic [1:0] b_resp_i
);

  import jd_pkg::*;

  localparam int GaugeDelay = 10;
  localparam int Slots = 4;
  localparam int WriteBursts = 2;
  localparam int MaxWrites = 4;
  localparam int MapRamWords = 64;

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
      bin_q   <= '0;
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

  // Gauge record 10 cycles after its request, subordinate responses legal but otherwise free, with
  // zero data that no property reads, and the device
  rec_wr_t wr;
  axi_req_t axi_req;
  rec_rsp_t rsp;
  stream_events_t events;
  logic [6:0] reads_accepted;
  logic [6:0] reads_done;
  logic [3:0] r_beat;
  logic [6:0] writes_accepted;
  logic [6:0] b_done;

  jd_stream_formal_bench #(
      .Slots      (Slots),
      .WriteBursts(WriteBursts),
      .MaxWrites  (MaxWrites),
      .MapRamWords(MapRamWords),
      .GaugeDelay (GaugeDelay)
  ) u_bench (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ring_i           (ring),
      .req_i            (req),
      .ar_ready_i       (ar_ready_i),
      .aw_ready_i       (aw_ready_i),
      .w_ready_i        (w_ready_i),
      .r_valid_i        (r_valid_i),
      .r_resp_i         (r_resp_i),
      .r_payload_i      (1'b0),
      .r_data_i         ('0),
      .b_valid_i        (b_valid_i),
      .b_resp_i         (b_resp_i),
      .wr_o             (wr),
      .axi_req_o        (axi_req),
      .rsp_o            (rsp),
      .events_o         (events),
      .reads_accepted_o (reads_accepted),
      .reads_done_o     (reads_done),
      .r_beat_o         (r_beat),
      .writes_accepted_o(writes_accepted),
      .b_done_o         (b_done)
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
        aw_any_q  <= 1'b1;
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
      assert (ar_raised_q - reads_done <= 7'(Slots));
      assert (writes_accepted - b_done <= 7'(MaxWrites));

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

      // Every bin not served from memory is counted as late, skipped, stale or read error
      assert (events.late == (rsp.valid && rsp.status == REC_LATE));
      assert (events.skipped == (rsp.valid && rsp.status == REC_SKIPPED));
      assert (events.stale == (rsp.valid && rsp.status == REC_STALE));
      assert (events.rerr_bin == (rsp.valid && rsp.status == REC_RERR));

      // Deliberately false, to show that reads and writes take place within the depth
`ifdef SANITY_READS
      assert (ar_raised_q < 7'd2);
`endif
`ifdef SANITY_WRITES
      assert (writes_accepted == '0);
`endif
    end
  end

endmodule
