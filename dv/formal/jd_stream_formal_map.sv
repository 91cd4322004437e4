// State streamer formal harness, short pulses

module jd_stream_formal_map (
    input logic       clk_i,
    input logic       start_i,
    input logic [1:0] r_resp_i,
    input logic [3:0] r_tag_low_i,
    input logic [3:0] r_tag_high_i,
    input logic       r_valid_i,
    input logic       b_valid_i,
    input logic [1:0] b_resp_i
);

  import jd_pkg::*;

  localparam int GaugeDelay = 10;
  localparam int Pulses = 4;
  localparam int Bins = 32;
  localparam int BurstBeats = 16;

  // Reset from the bench
  logic rst_n;

  // Four one-burst pulses, each in its own state area, the first one reinitialized
  ring_t ring;
  always_comb begin
    ring = '0;
    for (int i = 0; i < RingDepth; i++) begin
      ring[i].valid = 1'b1;
      ring[i].reinit = i == 0;
      ring[i].seq = SeqWidth'(i);
      ring[i].cfg.win_length = len_t'(Bins);
      ring[i].cfg.win_offset = 22'd64;
      ring[i].cfg.state_base = (AxiAddrWidth - 12)'(i);
    end
  end

  // Ask for one bin per slot, starting each pulse when start_i is high after the last one ended
  logic slot_q;
  logic active_q;
  logic [1:0] pulse_q;
  logic [4:0] bin_q;
  logic done_q;
  rec_req_t req;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
      active_q <= 1'b0;
      pulse_q <= '0;
      bin_q <= '0;
      done_q <= 1'b0;
    end else begin
      slot_q <= !slot_q;
      if (!active_q && !done_q && !slot_q && start_i) begin
        active_q <= 1'b1;
      end
      if (req.valid) begin
        bin_q <= bin_q + 1'b1;
        if (bin_q == 5'(Bins - 1)) begin
          active_q <= 1'b0;
          pulse_q  <= pulse_q + 1'b1;
          done_q   <= pulse_q == 2'(Pulses - 1);
        end
      end
    end
  end

  always_comb begin
    req = '0;
    req.valid = rst_n && active_q && !slot_q;
    req.sop = req.valid && bin_q == 0;
    req.eop = req.valid && bin_q == 5'(Bins - 1);
    req.ring_idx = pulse_q;
    req.bin = bin_t'(bin_q);
  end

  // Return each bin's record, tagged with its pulse, a fixed delay after the request, from a
  // subordinate that takes every request at once and answers with legal but free timing; only
  // the record tags carry data
  rec_wr_t wr;
  axi_req_t axi_req;
  rec_rsp_t rsp;
  stream_events_t events;
  logic [2:0] reads_accepted;
  logic [2:0] reads_done;
  logic [3:0] r_beat;
  logic [2:0] writes_accepted;
  logic [2:0] b_done;
  logic [AxiDataWidth-1:0] r_data;
  logic ar_ready;

  assign ar_ready = 1'b1;

  always_comb begin
    r_data = '0;
    r_data[5:2] = r_tag_low_i;
    r_data[128+5:128+2] = r_tag_high_i;
  end

  jd_stream_formal_bench #(
      .Slots       (4),
      .WriteBursts (2),
      .MaxWrites   (4),
      .MapRamWords (64),
      .GaugeDelay  (GaugeDelay),
      .TagByRing   (1'b1),
      .CountWidth  (3),
      .PayloadWidth(8)
  ) u_bench (
      .clk_i            (clk_i),
      .reset_i          (1'b0),
      .enable_i         (1'b1),
      .ring_i           (ring),
      .req_i            (req),
      .ar_ready_i       (ar_ready),
      .aw_ready_i       (1'b1),
      .w_ready_i        (1'b1),
      .r_valid_i        (r_valid_i),
      .r_resp_i         (r_resp_i),
      .r_payload_i      ({r_tag_high_i, r_tag_low_i}),
      .r_data_i         (r_data),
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

  // Read tracking: the state base names the pulse of a read
  logic ar_open_q;
  logic ar_raise;
  logic [1:0] ar_pulse;
  logic [1:0] ar_last_q;
  logic ar_any_q;
  logic [Pulses-1:0] ar_seen_q;
  logic [Pulses-1:0] map_at_ar_q;
  logic [3:0][1:0] read_order_q;
  logic [1:0] r_pulse;
  logic r_take;
  logic [Pulses-1:0][BurstBeats-1:0] arrived_q;
  logic [Pulses-1:0][BurstBeats-1:0] beat_error_q;
  logic [Pulses-1:0][BurstBeats-1:0][7:0] beat_tags_q;
  logic [Pulses-1:0] asked_q;
  logic [Pulses-1:0] asked_before_q;

  // Failed-write bit of burst 0, the only burst index in use
  logic map_q;

  assign ar_raise = axi_req.ar_valid && !ar_open_q;
  assign ar_pulse = axi_req.ar.addr[13:12];
  assign r_pulse  = read_order_q[reads_done[1:0]];
  assign r_take   = r_valid_i && axi_req.r_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ar_open_q <= 1'b0;
      ar_last_q <= '0;
      ar_any_q <= 1'b0;
      ar_seen_q <= '0;
      map_at_ar_q <= '0;
      arrived_q <= '0;
      beat_error_q <= '0;
      asked_q <= '0;
      asked_before_q <= '0;
      map_q <= 1'b0;
    end else begin
      if (req.sop) asked_q[pulse_q] <= 1'b1;
      asked_before_q <= asked_q;
      ar_open_q <= axi_req.ar_valid && !ar_ready;
      if (ar_raise) begin
        ar_last_q <= ar_pulse;
        ar_any_q <= 1'b1;
        ar_seen_q[ar_pulse] <= 1'b1;
        map_at_ar_q[ar_pulse] <= map_q;
      end
      if (axi_req.ar_valid && ar_ready) read_order_q[reads_accepted[1:0]] <= ar_pulse;
      if (r_take) begin
        arrived_q[r_pulse][r_beat] <= 1'b1;
        beat_error_q[r_pulse][r_beat] <= r_resp_i[1];
        beat_tags_q[r_pulse][r_beat] <= {r_tag_high_i, r_tag_low_i};
      end

      // Set the bit on an error response and clear it on OKAY, as no attempt can be dropped here
      if (b_valid_i && axi_req.b_ready) map_q <= b_resp_i[1];
    end
  end

  // Status of a request in its own cycle, before the AR rule of the next cycle
  logic [3:0] req_beat;
  logic req_arrived;
  logic req_error;
  logic [3:0] req_tag;
  rec_status_e req_status;
  logic req_by_map;

  assign req_beat = bin_q[4:1];

  always_comb begin
    req_arrived = arrived_q[pulse_q][req_beat];
    req_error = beat_error_q[pulse_q][req_beat];
    req_tag = bin_q[0] ? beat_tags_q[pulse_q][req_beat][7:4] : beat_tags_q[pulse_q][req_beat][3:0];
    if (r_take && r_pulse == pulse_q && r_beat == req_beat && reads_accepted != reads_done) begin
      req_arrived = 1'b1;
      req_error = r_resp_i[1];
      req_tag = bin_q[0] ? r_tag_high_i : r_tag_low_i;
    end
    req_by_map = 1'b0;
    if (pulse_q == 0) req_status = REC_REINIT;
    else if (!req_arrived) req_status = REC_LATE;
    else if (req_error) req_status = REC_RERR;
    else if (req_tag != 4'(pulse_q - 1'b1) || map_at_ar_q[pulse_q]) begin
      req_status = REC_STALE;
      req_by_map = req_tag == 4'(pulse_q - 1'b1);
    end else req_status = REC_HIT;
  end

  // Expected responses, with the AR rule applied one cycle after the request
  logic ask_q;
  logic [1:0] ask_pulse_q;
  rec_status_e ask_status_q;
  logic [3:0] ask_tag_q;
  logic ask_by_map_q;
  logic [RecReadLatency-2:0] exp_valid_q;
  rec_status_e [RecReadLatency-2:0] exp_status_q;
  logic [RecReadLatency-2:0][3:0] exp_tag_q;
  logic [RecReadLatency-2:0] exp_by_map_q;
  rec_status_e ask_final;

  always_comb begin
    ask_final = ask_status_q;
    if (ask_status_q != REC_REINIT && !ar_seen_q[ask_pulse_q]
        && !(ar_raise && ar_pulse == ask_pulse_q)) begin
      ask_final = REC_SKIPPED;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ask_q <= 1'b0;
      exp_valid_q <= '0;
      exp_by_map_q <= '0;
    end else begin
      ask_q <= req.valid;
      ask_pulse_q <= pulse_q;
      ask_status_q <= req_status;
      ask_tag_q <= req_tag;
      ask_by_map_q <= req_by_map;
      exp_valid_q <= {exp_valid_q[RecReadLatency-3:0], ask_q};
      exp_by_map_q <= {exp_by_map_q[RecReadLatency-3:0], ask_q && ask_by_map_q};
      exp_status_q <= {exp_status_q[RecReadLatency-3:0], ask_final};
      exp_tag_q <= {exp_tag_q[RecReadLatency-3:0], ask_tag_q};
    end
  end

  // Properties
  localparam int Last = RecReadLatency - 2;

  always_comb begin
    if (rst_n) begin
      // Reads ascend pulse by pulse and never for the reinitialized pulse
      if (ar_raise) begin
        assert (ar_pulse != 0);
        if (ar_any_q) assert (ar_pulse > ar_last_q);

        // A burst asked for two or more cycles ago is never read
        assert (!asked_before_q[ar_pulse]);

        // Read-after-write interlock: the write of every earlier pulse has its B
        assert (b_done >= 3'(ar_pulse));
      end

      // Status and record of every response
      assert (rsp.valid == exp_valid_q[Last]);
      if (exp_valid_q[Last]) begin
        assert (rsp.status == exp_status_q[Last]);
        if (exp_status_q[Last] inside {REC_HIT, REC_STALE})
          assert (rsp.record.tag == exp_tag_q[Last]);
          else assert (rsp.record == '0);
      end

      // Deliberately false, to show that both map outcomes take place within the depth
`ifdef REACH_HIT
      assert (!(rsp.valid && rsp.status == REC_HIT));
`endif
`ifdef REACH_MAP_STALE
      assert (!(exp_valid_q[Last] && exp_by_map_q[Last] && rsp.status == REC_STALE));
`endif
    end
  end

endmodule
