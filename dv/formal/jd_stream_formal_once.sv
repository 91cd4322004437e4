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

  // Invariants for induction, which read the device's own auxiliary state
`ifdef ONCE_INDUCT
  localparam int ReadPtrWidth = $clog2(Slots) + 1;
  localparam int WritePtrWidth = $clog2(WriteBursts + MaxWrites) + 1;
  localparam int LastAt = 2 * Bins - 2;

  // Stimulus a given number of cycles back, as pulse and position, or none before reset
  typedef struct packed {
    logic valid;
    logic [1:0] pulse;
    logic [8:0] at;
  } moment_t;

  function automatic moment_t back(logic [1:0] pulse, logic [8:0] at, int cycles);
    moment_t m;
    m.valid = 1'b1;
    m.pulse = pulse;
    m.at = at - 9'(cycles);
    if (at < 9'(cycles)) begin
      m.valid = pulse != '0;
      m.pulse = pulse - 1'b1;
      m.at = at + 9'(Period - cycles);
    end
    return m;
  endfunction

  function automatic rec_req_t request_at(moment_t m);
    rec_req_t r;
    r = '0;
    r.valid = m.valid && m.pulse != 2'(Pulses) && m.at <= 9'(LastAt) && !m.at[0];
    r.sop = r.valid && m.at == '0;
    r.eop = r.valid && m.at == 9'(LastAt);
    r.ring_idx = m.pulse;
    r.bin = bin_t'(m.at[8:1]);
    return r;
  endfunction

  // Latest request made at or before a moment
  function automatic rec_req_t request_by(moment_t m);
    moment_t last;
    last = m;
    last.at = (m.at > 9'(LastAt)) ? 9'(LastAt) : {m.at[8:1], 1'b0};
    return request_at(last);
  endfunction

  // Bursts whose first or last record was asked for at or before a moment
  function automatic logic [2:0] bursts_by(moment_t m, int first_at);
    if (!m.valid) return '0;
    return 3'(2 * m.pulse) + 3'(m.at >= 9'(first_at)) + 3'(m.at >= 9'(first_at + RecordsPerBurst * 2));
  endfunction

  // Time of the last record of burst n on the gauge port
  function automatic logic [TimeWidth-1:0] complete_time(logic [2:0] n);
    return TimeWidth'(n[2:1]) * TimeWidth'(Period) + TimeWidth'(n[0]) * TimeWidth'(2 * RecordsPerBurst) +
        TimeWidth'(2 * RecordsPerBurst - 2 + GaugeDelay);
  endfunction

  rec_req_t rec_in_write;
  rec_req_t rec_last;
  logic [2:0] first_seen;
  logic [2:0] first_taken;
  logic [2:0] last_seen;
  logic [ReadPtrWidth-1:0] reads_open;
  logic [WritePtrWidth-1:0] writes_open;
  logic [WritePtrWidth-1:0] w_open;
  logic [WritePtrWidth-1:0] writes_held;
  logic [6:0] unwritten;
  logic [6:0] unwritten_held;
  logic first_held;

  assign rec_in_write = request_at(back(pulse_q, at_q, GaugeDelay + 1));
  assign rec_last = request_by(back(pulse_q, at_q, GaugeDelay + 2));
  assign first_seen = bursts_by(back(pulse_q, at_q, GaugeDelay + 1), 0);
  assign first_taken = bursts_by(back(pulse_q, at_q, GaugeDelay + 2), 0);
  assign last_seen = bursts_by(back(pulse_q, at_q, GaugeDelay + 1), 2 * RecordsPerBurst - 2);

  assign reads_open = u_bench.u_dut.u_read.alloc_ptr_q - u_bench.u_dut.u_read.arr_ptr_q;
  assign writes_open = u_bench.u_dut.u_write.aw_ptr_q - u_bench.u_dut.u_write.res_ptr_q;
  assign w_open = u_bench.u_dut.u_write.wd_ptr_q - u_bench.u_dut.u_write.res_ptr_q;
  assign writes_held = u_bench.u_dut.u_write.col_ptr_q - u_bench.u_dut.u_write.aw_ptr_q;
  assign first_held = u_bench.u_dut.u_write.wr_q.valid && u_bench.u_dut.u_write.wr_q.bin[4:0] == '0;
  assign unwritten = 7'(first_seen) - aw_count_q;
  assign unwritten_held = 7'(first_held) + 7'(writes_held) + 7'(aw_raise);

  always_comb begin
    if (rst_n) begin
      // Stimulus as a function of the time since reset
      assert (pulse_q <= 2'(Pulses));
      assert (at_q < 9'(Period));
      if (pulse_q != 2'(Pulses))
        assert (now_q == TimeWidth'(pulse_q) * TimeWidth'(Period) + TimeWidth'(at_q));
        else assert (at_q == '0 && now_q >= TimeWidth'(Pulses * Period));
      for (int i = 0; i < GaugeDelay; i++) begin
        assert (u_bench.delay_q[i].valid == request_at(back(pulse_q, at_q, i + 1)).valid);
        if (u_bench.delay_q[i].valid)
          assert (u_bench.delay_q[i] == request_at(back(pulse_q, at_q, i + 1)));
      end

      // Records on the write side
      assert (u_bench.u_dut.u_write.wr_q.valid == rec_in_write.valid);
      if (rec_in_write.valid) begin
        assert (u_bench.u_dut.u_write.wr_q.sop == rec_in_write.sop);
        assert (u_bench.u_dut.u_write.wr_q.eop == rec_in_write.eop);
        assert (u_bench.u_dut.u_write.wr_q.ring_idx == rec_in_write.ring_idx);
        assert (u_bench.u_dut.u_write.wr_q.bin == rec_in_write.bin);
      end
      assert (u_bench.u_dut.u_write.aux_rec_q == rec_last.valid);
      if (rec_last.valid) begin
        assert (u_bench.u_dut.u_write.aux_rec_seq_q == SeqWidth'(rec_last.ring_idx));
        assert (u_bench.u_dut.u_write.aux_rec_bin_q == rec_last.bin);
        assert (u_bench.u_dut.u_write.wr_seq_q == SeqWidth'(rec_last.ring_idx));
      end
      assert (u_bench.u_dut.u_write.col_ptr_q == WritePtrWidth'(first_taken));
      assert (u_bench.u_dut.u_write.wr_base_q == '0);
      assert (u_bench.u_dut.u_write.last_valid_q == (first_taken != '0));
      if (first_taken != '0) begin
        assert (u_bench.u_dut.u_write.last_seq_q == SeqWidth'((first_taken - 1'b1) / Bursts));
        assert (u_bench.u_dut.u_write.last_burst_q == BurstIndexWidth'((first_taken - 1'b1) % Bursts));
      end
      assert (complete_q == 7'(last_seen));
      for (int n = 0; n < WriteBursts; n++) begin
        if (7'(n) >= w_done_q && 7'(n) < complete_q) begin
          assert (complete_time_q[n[0]] == complete_time(3'(n)));
        end
        if (7'(n + WriteBursts) >= w_done_q && 7'(n + WriteBursts) < complete_q) begin
          assert (complete_time_q[n[0]] == complete_time(3'(n + WriteBursts)));
        end
      end
      assert (w_done_q <= aw_count_q && aw_count_q <= complete_q);
      assert (ar_count_q <= b_done);

      // Attempt queue and buffer addresses hold the bursts in order
      assert (u_bench.u_dut.u_write.res_ptr_q == WritePtrWidth'(b_done));
      for (int a = 0; a < Pulses * Bursts; a++) begin
        if (u_bench.u_dut.u_write.res_ptr_q <= WritePtrWidth'(a) &&
            WritePtrWidth'(a) < u_bench.u_dut.u_write.col_ptr_q) begin
          assert (u_bench.u_dut.u_write.q_seq_q[a%(WriteBursts+MaxWrites)] == SeqWidth'(a / Bursts));
          assert (u_bench.u_dut.u_write.q_burst_q[a%(WriteBursts+MaxWrites)] == BurstIndexWidth'(a % Bursts));
        end
        if (u_bench.u_dut.u_write.wd_ptr_q <= WritePtrWidth'(a) &&
            WritePtrWidth'(a) < u_bench.u_dut.u_write.col_ptr_q) begin
          assert (u_bench.u_dut.u_write.buf_addr_q[a%WriteBursts] == BurstIndexWidth'(a % Bursts));
        end
      end
      if (u_bench.u_dut.u_write.aw_valid_q) begin
        assert (axi_req.aw.addr == AxiAddrWidth'({BurstIndexWidth'((u_bench.u_dut.u_write.aw_ptr_q - 1'b1) % Bursts), 9'b0}));
      end
      assert (w_done_q == u_bench.u_axi.w_last_q);

      // Subordinate counts against the device's queues
      assert (reads_done <= reads_accepted && reads_accepted <= 7'(Pulses * Bursts));
      assert (b_done <= w_done_q && b_done <= writes_accepted && writes_accepted <= 7'(Pulses * Bursts));
      assert (ar_count_q + 7'(ar_raise) == reads_accepted + 7'(axi_req.ar_valid));
      assert (reads_accepted - reads_done <= 7'(Slots) - 7'(axi_req.ar_valid));
      assert (reads_open == ReadPtrWidth'(reads_accepted - reads_done + 7'(axi_req.ar_valid)));
      assert (r_beat == u_bench.u_dut.u_read.arr_beat_q);
      assert (aw_count_q + 7'(aw_raise) == writes_accepted + 7'(axi_req.aw_valid));
      assert (writes_accepted - b_done <= 7'(MaxWrites) - 7'(axi_req.aw_valid));
      assert (writes_open == WritePtrWidth'(writes_accepted - b_done + 7'(axi_req.aw_valid)));
      assert (w_done_q - b_done <= 7'(MaxWrites));
      assert (w_open == WritePtrWidth'(w_done_q - b_done));
      assert (unwritten == unwritten_held);
      assert (!u_bench.u_dut.u_write.drop_q && !u_bench.u_dut.u_write.dropped_q);

      // Waits and ages of the subordinate
      assert (ar_wait_q <= 3'(AddrWait) && aw_wait_q <= 3'(AddrWait) && w_stall_q <= 3'(WriteStall));
      assert (ar_open_q == (ar_wait_q != '0));
      assert (aw_open_q == (aw_wait_q != '0));
      assert (b_age_q <= 6'(BLatency));
      if (!b_owed) assert (b_age_q == '0);
    end
  end

  // Read side against the pulse being asked for, as in the streamer harness
  localparam int ReadBursts = Pulses * Bursts;

  logic asking;
  logic [1:0] seq_next;
  logic [2:0] reads_issued;
  logic [2:0] reads_used;
  logic [2:0] last_asked;

  assign asking = pulse_q != 2'(Pulses) && at_q >= 9'd2 && at_q <= 9'(LastAt);
  assign seq_next = pulse_q + 2'(pulse_q != 2'(Pulses) && at_q > 9'(LastAt));
  assign reads_issued = 3'(reads_accepted + 7'(axi_req.ar_valid));
  assign last_asked = bursts_by(back(pulse_q, at_q, 2), 2 * RecordsPerBurst - 2);
  assign reads_used = (last_asked > 3'(Bursts)) ? last_asked - 3'(Bursts) : '0;

  always_comb begin
    if (rst_n) begin
      if (asking) begin
        assert (u_bench.u_dut.u_read.cur_valid_q && u_bench.u_dut.u_read.cur_seq_q == SeqWidth'(pulse_q));
      end else begin
        assert (!u_bench.u_dut.u_read.cur_valid_q ||
                (seq_next != '0 && u_bench.u_dut.u_read.cur_seq_q == SeqWidth'(seq_next - 1'b1)));
      end
      assert (!u_bench.u_dut.u_read.cur_valid_q ||
              u_bench.u_dut.u_read.cur_idx_q == ring_idx_t'(u_bench.u_dut.u_read.cur_seq_q));
      assert (!u_bench.u_dut.u_read.cur_valid_q ||
              u_bench.u_dut.u_read.cur_reinit_q == (u_bench.u_dut.u_read.cur_idx_q == '0));
      assert (!u_bench.u_dut.u_read.cur_valid_q || u_bench.u_dut.u_read.rd_valid_q);
      if (u_bench.u_dut.u_read.rd_valid_q) begin
        assert (u_bench.u_dut.u_read.cur_valid_q);
        assert (u_bench.u_dut.u_read.rd_seq_q == u_bench.u_dut.u_read.cur_seq_q ||
                u_bench.u_dut.u_read.rd_seq_q == u_bench.u_dut.u_read.cur_seq_q + 1'b1);
        assert (u_bench.u_dut.u_read.rd_idx_q == ring_idx_t'(u_bench.u_dut.u_read.rd_seq_q));
        assert (u_bench.u_dut.u_read.rd_reinit_q == (u_bench.u_dut.u_read.rd_seq_q == '0));
        assert (u_bench.u_dut.u_read.rd_burst_q <= u_bench.u_dut.u_read.rd_count_q);
        assert (u_bench.u_dut.u_read.rd_count_q <= 3'(Bursts));
        assert (u_bench.u_dut.u_read.rd_reinit_q || u_bench.u_dut.u_read.rd_count_q == 3'(Bursts));
        assert (u_bench.u_dut.u_read.rd_base_q == '0);
        if (!u_bench.u_dut.u_read.rd_reinit_q) begin
          assert (3'(u_bench.u_dut.u_read.rd_seq_q - 1'b1) * 3'(Bursts) + 3'(u_bench.u_dut.u_read.rd_burst_q) ==
                  reads_issued);
        end
      end
      assert (u_bench.u_dut.u_read.aux_issued_q == (reads_issued != '0));
      if (u_bench.u_dut.u_read.aux_issued_q) begin
        assert (u_bench.u_dut.u_read.cur_valid_q);
        assert (3'(u_bench.u_dut.u_read.aux_issue_seq_q - 1'b1) * 3'(Bursts) +
                3'(u_bench.u_dut.u_read.aux_issue_burst_q) == reads_issued - 1'b1);
        assert (u_bench.u_dut.u_read.aux_issue_seq_q <= u_bench.u_dut.u_read.cur_seq_q + 1'b1);
        assert (u_bench.u_dut.u_read.aux_issue_seq_q != '0);
      end
      assert (reads_issued <= 3'(ReadBursts));

      // Slot table, slot pointers and the AR register hold the reads in order
      assert (u_bench.u_dut.u_read.alloc_ptr_q == ReadPtrWidth'(reads_issued));
      assert (u_bench.u_dut.u_read.arr_ptr_q == ReadPtrWidth'(reads_done));
      assert (u_bench.u_dut.u_read.use_ptr_q == ReadPtrWidth'(reads_used));
      for (int n = 0; n < ReadBursts; n++) begin
        if (reads_issued > 3'(n) && reads_issued <= 3'(n + Slots)) begin
          assert (u_bench.u_dut.u_read.slot_seq_q[n%Slots] == TagWidth'(n / Bursts + 1));
          assert (u_bench.u_dut.u_read.slot_burst_q[n%Slots] == BurstIndexWidth'(n % Bursts));
        end
      end
      if (u_bench.u_dut.u_read.ar_valid_q) begin
        assert (axi_req.ar.addr == AxiAddrWidth'({BurstIndexWidth'((reads_issued - 1'b1) % Bursts), 9'b0}));
      end
      assert (u_bench.u_dut.u_read.use_dist == '0 ||
              u_bench.u_dut.u_read.aux_issue_seq_q == u_bench.u_dut.u_read.cur_seq_q ||
              u_bench.u_dut.u_read.aux_issue_seq_q == u_bench.u_dut.u_read.cur_seq_q + 1'b1);
      assert (!u_bench.u_dut.u_read.aux_asked_q || (u_bench.u_dut.u_read.cur_valid_q &&
              u_bench.u_dut.u_read.aux_asked_seq_q <= u_bench.u_dut.u_read.cur_seq_q));
    end
  end

  // Deadlines of each burst's AW, W beats, B response, read handshake and read data. The slacks
  // leave a few cycles of margin, and the proof checks every deadline.
  localparam int BSlack = 46;
  localparam int IssueSlack = 14;
  localparam int AwSlack = 6;
  localparam int WriteStart = 10;
  localparam int LastBeat = ReadLatency + 1 + 2 * (BurstBeats - 1);

  function automatic logic [TimeWidth-1:0] b_deadline(int n);
    return complete_time(3'(n)) + TimeWidth'(BSlack);
  endfunction

  function automatic logic [TimeWidth-1:0] ar_deadline(int n);
    return b_deadline(n) + TimeWidth'(IssueSlack);
  endfunction

  function automatic logic [TimeWidth-1:0] read_start(int n);
    logic [TimeWidth-1:0] start;
    start = ar_deadline(0);
    for (int i = 1; i <= n; i++) begin
      start = (ar_deadline(i) > start + TimeWidth'(LastBeat)) ? ar_deadline(i) :
          start + TimeWidth'(LastBeat);
    end
    return start;
  endfunction

  // Beats due by a time after a start, one every two cycles from the first
  function automatic logic [TimeWidth-1:0] beats_due(logic [TimeWidth-1:0] since, int first);
    logic [TimeWidth-1:0] beats;
    beats = ((since - TimeWidth'(first)) >> 1) + 1'b1;
    return (beats > TimeWidth'(BurstBeats)) ? TimeWidth'(BurstBeats) : beats;
  endfunction

  logic [10:0] beats_done;
  logic [10:0] w_beats_done;
  logic [ 2:0] b_since_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) b_since_q <= '1;
    else if (b_valid_i && axi_req.b_ready) b_since_q <= '0;
    else if (b_since_q != '1) b_since_q <= b_since_q + 1'b1;
  end
  logic [RecReadLatency-1:0] req_hist;

  assign beats_done   = 11'(reads_done) * 11'(BurstBeats) + 11'(r_beat);
  assign w_beats_done = 11'(w_done_q) * 11'(BurstBeats) + 11'(u_bench.u_dut.u_write.wd_beat_q);

  always_comb begin
    for (int i = 0; i < RecReadLatency; i++) begin
      req_hist[i] = request_at(back(pulse_q, at_q, i + 1)).valid;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_bench.u_dut.u_read.aux_req_pipe_q == req_hist);

      // The failed-write map is busy only in the few cycles after a B response
      assert (u_bench.u_dut.u_fail_map.count <= 1);
      assert (u_bench.u_dut.u_fail_map.idle_o || b_since_q <= 3'd4);
      if (b_valid_i && axi_req.b_ready) assert (u_bench.u_dut.u_fail_map.idle_o);
      for (int i = 0; i < RecReadLatency; i++) begin
        if (req_hist[i]) assert (rsp_pulse_q[i] == back(pulse_q, at_q, i + 1).pulse);
      end
      for (int n = 0; n < Pulses * Bursts; n++) begin
        logic [TimeWidth-1:0] since_complete;
        since_complete = now_q - complete_time(3'(n));
        if (now_q >= complete_time(3'(n)) + TimeWidth'(AwSlack)) assert (writes_accepted > 7'(n));
        if (now_q >= complete_time(3'(n)) + TimeWidth'(WriteStart)) begin
          assert (w_beats_done >= 11'(n * BurstBeats) + 11'(beats_due(since_complete, WriteStart)));
        end
      end
      for (int n = 0; n < ReadBursts; n++) begin
        logic [TimeWidth-1:0] start;
        logic [TimeWidth-1:0] since;
        start = read_start(n);
        since = now_q - start;
        if (now_q >= b_deadline(n)) assert (b_done > 7'(n));
        if (now_q >= ar_deadline(n)) assert (reads_accepted > 7'(n));
        if (now_q > start && reads_done == 7'(n) && reads_accepted > 7'(n)) begin
          assert (read_age_q[n%Slots] >= ((since > TimeWidth'(63)) ? 6'd63 : 6'(since)));
        end
        if (now_q >= start + TimeWidth'(ReadLatency + 2)) begin
          assert (beats_done >= 11'(n * BurstBeats) + 11'(beats_due(since, ReadLatency + 2)));
        end
      end
    end
  end

  // Count the reads and writes of one burst that the solver picks and holds
  logic [1:0] witness_pulse_q;
  logic witness_burst_q;
  logic [1:0] witness_reads_q;
  logic [1:0] witness_writes_q;
  logic witness_read;
  logic witness_write;
  logic [2:0] witness_read_index;
  logic [2:0] witness_write_index;

  // Leave the witness without reset, so the solver chooses it in the first cycle and it never
  // changes after.
  always_ff @(posedge clk_i) begin
    witness_pulse_q <= witness_pulse_q;
    witness_burst_q <= witness_burst_q;
  end

  assign witness_read = u_bench.u_dut.u_read.issue &&
      u_bench.u_dut.u_read.rd_seq_q == SeqWidth'(witness_pulse_q) &&
      u_bench.u_dut.u_read.rd_burst_q == (BurstIndexWidth + 1)'(witness_burst_q);
  assign witness_write = u_bench.u_dut.u_write.issue_aw &&
      u_bench.u_dut.u_write.aux_aw_entry_seq == SeqWidth'(witness_pulse_q) &&
      u_bench.u_dut.u_write.aux_aw_entry_burst == BurstIndexWidth'(witness_burst_q);
  assign witness_read_index = 3'(witness_pulse_q - 1'b1) * 3'(Bursts) + 3'(witness_burst_q);
  assign witness_write_index = 3'(witness_pulse_q) * 3'(Bursts) + 3'(witness_burst_q);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      witness_reads_q  <= '0;
      witness_writes_q <= '0;
    end else begin
      if (witness_read && witness_reads_q != '1) witness_reads_q <= witness_reads_q + 1'b1;
      if (witness_write && witness_writes_q != '1) witness_writes_q <= witness_writes_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Read and written at most once, and read and written by their deadlines
      assert (witness_reads_q <= 2'd1);
      assert (witness_writes_q <= 2'd1);
      if (witness_pulse_q != '0 && witness_pulse_q <= 2'(Pulses) && now_q >= ar_deadline(
              witness_read_index
          )) begin
        assert (witness_reads_q == 2'd1);
      end
      if (witness_pulse_q < 2'(Pulses) && now_q >= complete_time(
              witness_write_index
          ) + TimeWidth'(WriteDeadline)) begin
        assert (witness_writes_q == 2'd1);
      end

      // Witness counts against the read and write counts
      if (witness_pulse_q != '0 && witness_pulse_q <= 2'(Pulses)) begin
        assert (witness_reads_q == 2'(reads_issued > witness_read_index));
      end else begin
        assert (witness_reads_q == '0);
      end
      if (witness_pulse_q < 2'(Pulses)) begin
        assert (witness_writes_q == 2'(3'(aw_count_q + 7'(aw_raise)) > witness_write_index));
      end else begin
        assert (witness_writes_q == '0);
      end
    end
  end
`endif

endmodule
