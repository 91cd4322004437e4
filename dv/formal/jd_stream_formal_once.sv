// State streamer formal harness, exactly once under bounds

`ifndef ONCE_PERIOD
`define ONCE_PERIOD 136
`endif

module jd_stream_formal_once (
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

  // Small configuration of the state streamer specification
  localparam int Slots = 2;
  localparam int WriteBursts = 2;
  localparam int MaxWrites = 2;
  localparam int MapRamWords = 64;
  localparam int Bins = 64;
  localparam int Bursts = Bins / RecordsPerBurst;
  localparam int Pulses = 2;
  localparam int GaugeDelay = 4;
  localparam int Period = `ONCE_PERIOD;

  // Memory bounds, and the deadline of each burst's last W beat after its last record
  localparam int AddrWait = 1;
  localparam int WriteStall = 1;
  localparam int ReadLatency = 8;
  localparam int BLatency = 2;
  localparam int WriteDeadline = 40;

  localparam int TimeWidth = 10;
  localparam int BurstBeats = 16;

  // Reset from the bench
  logic rst_n;

  // Count cycles for the deadlines
  logic [TimeWidth-1:0] now_q;
  always_ff @(posedge clk_i) begin
    if (!rst_n) now_q <= '0;
    else if (now_q != '1) now_q <= now_q + 1'b1;
  end

  // Pulses of one geometry, the first one reinitialized
  ring_t ring;
  always_comb begin
    ring = '0;
    for (int i = 0; i < RingDepth; i++) begin
      ring[i].valid = 1'b1;
      ring[i].reinit = i == 0;
      ring[i].seq = SeqWidth'(i);
      ring[i].cfg.win_length = len_t'(Bins);
      ring[i].cfg.win_offset = 22'd64;
      ring[i].cfg.state_base = '0;
    end
  end

  // Ask for one bin every two cycles, one pulse every Period cycles
  logic [8:0] at_q;
  logic [1:0] pulse_q;
  rec_req_t req;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      at_q <= '0;
      pulse_q <= '0;
    end else if (pulse_q != 2'(Pulses)) begin
      if (at_q == 9'(Period - 1)) begin
        at_q <= '0;
        pulse_q <= pulse_q + 1'b1;
      end else begin
        at_q <= at_q + 1'b1;
      end
    end
  end

  always_comb begin
    req = '0;
    req.valid = rst_n && pulse_q != 2'(Pulses) && at_q < 9'(2 * Bins) && !at_q[0];
    req.sop = req.valid && at_q == '0;
    req.eop = req.valid && at_q == 9'(2 * Bins - 2);
    req.ring_idx = pulse_q;
    req.bin = bin_t'(at_q[8:1]);
  end

  // Gauge delay, subordinate within AXI4 with zero data that no property reads, and the device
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
      .reset_i          (1'b0),
      .enable_i         (1'b1),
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
      .rst_no           (rst_n),
      .wr_o             (wr),
      .axi_req_o        (axi_req),
      .rsp_o            (rsp),
      .events_o         (events),
      .idle_o           (),
      .reads_accepted_o (reads_accepted),
      .reads_done_o     (reads_done),
      .r_beat_o         (r_beat),
      .writes_accepted_o(writes_accepted),
      .b_done_o         (b_done)
  );

  // Track waits, read ages and the owed B
  logic [2:0] ar_wait_q;
  logic [2:0] aw_wait_q;
  logic [2:0] w_stall_q;
  logic [Slots-1:0][5:0] read_age_q;
  logic [5:0] b_age_q;
  logic [6:0] w_done_q;
  logic b_owed;
  logic [$clog2(Slots)-1:0] read_head;

  assign b_owed = writes_accepted != b_done && w_done_q != b_done;
  assign read_head = reads_done[$clog2(Slots)-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ar_wait_q <= '0;
      aw_wait_q <= '0;
      w_stall_q <= '0;
      read_age_q <= '0;
      b_age_q <= '0;
      w_done_q <= '0;
    end else begin
      ar_wait_q <= (axi_req.ar_valid && !ar_ready_i) ? ar_wait_q + 1'b1 : '0;
      aw_wait_q <= (axi_req.aw_valid && !aw_ready_i) ? aw_wait_q + 1'b1 : '0;
      w_stall_q <= (axi_req.w_valid && !w_ready_i) ? w_stall_q + 1'b1 : '0;
      for (int i = 0; i < Slots; i++) begin
        if (read_age_q[i] != '1) read_age_q[i] <= read_age_q[i] + 1'b1;
      end
      if (r_valid_i && axi_req.r_ready && r_beat == 4'(BurstBeats - 1)) begin
        read_age_q[read_head+1'b1] <= 6'd1;
      end
      if (axi_req.ar_valid && ar_ready_i) read_age_q[reads_accepted[$clog2(Slots)-1:0]] <= 6'd1;
      b_age_q <= (b_owed && !(b_valid_i && axi_req.b_ready) && b_age_q != 6'(BLatency)) ?
          b_age_q + 1'b1 : (b_owed && !(b_valid_i && axi_req.b_ready)) ? b_age_q : '0;
      if (axi_req.w_valid && w_ready_i && axi_req.w.last) w_done_q <= w_done_q + 1'b1;
    end
  end

  // Keep the subordinate within the bounds
  always_comb begin
    if (rst_n) begin
      if (axi_req.ar_valid && ar_wait_q == 3'(AddrWait)) assume (ar_ready_i);
      if (axi_req.aw_valid && aw_wait_q == 3'(AddrWait)) assume (aw_ready_i);
      if (axi_req.w_valid && w_stall_q == 3'(WriteStall)) assume (w_ready_i);
      if (reads_accepted != reads_done && read_age_q[read_head] >= 6'(ReadLatency) + 2 * r_beat)
        assume (r_valid_i);
      if (b_owed && b_age_q == 6'(BLatency)) assume (b_valid_i);
    end
  end

  // Track the pulse of each response, reads, writes and complete bursts
  logic [RecReadLatency-1:0][1:0] rsp_pulse_q;
  logic [6:0] ar_count_q;
  logic [6:0] aw_count_q;
  logic [6:0] complete_q;
  logic [WriteBursts-1:0][TimeWidth-1:0] complete_time_q;
  logic ar_open_q;
  logic aw_open_q;
  logic ar_raise;
  logic aw_raise;
  logic [BurstIndexWidth-1:0] ar_burst;
  logic [BurstIndexWidth-1:0] aw_burst;
  logic [TimeWidth-1:0] write_wait;
  logic last_rsp_q;

  assign ar_raise   = axi_req.ar_valid && !ar_open_q;
  assign aw_raise   = axi_req.aw_valid && !aw_open_q;
  assign ar_burst   = axi_req.ar.addr[9+:BurstIndexWidth];
  assign aw_burst   = axi_req.aw.addr[9+:BurstIndexWidth];
  assign write_wait = now_q - complete_time_q[w_done_q[$clog2(WriteBursts)-1:0]];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      rsp_pulse_q <= '0;
      ar_count_q  <= '0;
      aw_count_q  <= '0;
      complete_q  <= '0;
      ar_open_q   <= 1'b0;
      aw_open_q   <= 1'b0;
      last_rsp_q  <= 1'b0;
    end else begin
      rsp_pulse_q <= {rsp_pulse_q[RecReadLatency-2:0], pulse_q};
      ar_open_q   <= axi_req.ar_valid && !ar_ready_i;
      aw_open_q   <= axi_req.aw_valid && !aw_ready_i;
      if (ar_raise) ar_count_q <= ar_count_q + 1'b1;
      if (aw_raise) aw_count_q <= aw_count_q + 1'b1;
      if (wr.valid && wr.bin[4:0] == 5'd31) begin
        complete_q <= complete_q + 1'b1;
        complete_time_q[complete_q[$clog2(WriteBursts)-1:0]] <= now_q;
      end
      if (rsp.valid && rsp_pulse_q[RecReadLatency-1] == 2'(Pulses - 1)) last_rsp_q <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // No bin late or skipped
      assert (!events.late);
      assert (!events.skipped);

      // Every bin of a pulse that is not reinitialized is read from memory
      if (rsp.valid) begin
        if (rsp_pulse_q[RecReadLatency-1] == '0)
          assert (rsp.status == REC_REINIT);
          else assert (rsp.status inside {REC_HIT, REC_STALE, REC_RERR});
      end

      // Read n is of burst n mod Bursts in pulse n / Bursts + 1, raised after write n has its B
      if (ar_raise) begin
        assert (ar_burst == BurstIndexWidth'(ar_count_q % Bursts));
        assert (b_done > ar_count_q);
      end

      // No burst dropped
      assert (!events.dropped);

      // Write n is of burst n mod Bursts in pulse n / Bursts, raised only after its last record
      if (aw_raise) begin
        assert (aw_burst == BurstIndexWidth'(aw_count_q % Bursts));
        assert (complete_q > aw_count_q);
      end

      // Every complete burst has its last W beat within the deadline
      if (complete_q > w_done_q) assert (write_wait <= TimeWidth'(WriteDeadline));

      // Deliberately false, to show that the depth covers every response and write
`ifdef ONCE_REACH
      assert (!(last_rsp_q && w_done_q == 7'(Pulses * Bursts)));
`endif
    end
  end

endmodule
