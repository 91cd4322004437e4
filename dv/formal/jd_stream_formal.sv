// State streamer formal harness

module jd_stream_formal (
    input logic                            clk_i,
    input logic                            reset_i,
    input logic                            drain_i,
    input logic                            resume_i,
    input logic                            start_i,
    input logic                            refuse_i,
    input logic                            rearm_i,
    input logic                            rearm_next_i,
    input logic                            reinit_i,
    input logic [                     1:0] reinit_first_i,
    input logic                            ar_ready_i,
    input logic                            aw_ready_i,
    input logic                            w_ready_i,
    input logic                            r_valid_i,
    input logic [                     1:0] r_resp_i,
    input logic [jd_pkg::AxiDataWidth-1:0] r_data_i,
    input logic                            b_valid_i,
    input logic [                     1:0] b_resp_i
);

  import jd_pkg::*;

  // Small configuration of the state streamer specification
  localparam int Slots = 2;
  localparam int WriteBursts = 2;
  localparam int MaxWrites = 2;
  localparam int MapRamWords = 64;
  localparam int GaugeDelay = 4;
  localparam int Bins = 96;
  localparam int BinBits = 7;
  localparam int CountWidth = 7;
  localparam int PulseLimit = 16384;

  logic rst_n;

  // Clear and set ENABLE in any cycle
  logic enable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) enable_q <= 1'b1;
    else if (drain_i) enable_q <= 1'b0;
    else if (resume_i) enable_q <= 1'b1;
  end

  // Pulses of three bursts with free gaps, whose windows can also open during a drain. The ring
  // holds the two pulses before the one being asked for and the one after it, each reinitialized
  // or not at will when its entry is first seen. An ARM can later rewrite the entry of a pulse
  // whose bin 0 has not been asked for as reinitialized, with the same seq. A launch can be refused,
  // though not two in a row: it uses up its seq and its ring entry and asks for no bin.
  logic phase_q;
  logic active_q;
  logic [BinBits-1:0] bin_q;
  logic [SeqWidth-1:0] seq_q;
  logic [RingDepth-1:0] reinit_q;
  ring_idx_t ahead_idx;
  logic launch;
  logic refuse;
  logic refused_q;
  rec_req_t req;
  ring_t ring;

  assign ahead_idx = ring_idx_t'(seq_q) + ring_idx_t'(2);
  assign launch = !active_q && !phase_q && start_i && seq_q < SeqWidth'(PulseLimit);
  assign refuse = launch && refuse_i && !refused_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      active_q <= 1'b0;
      bin_q <= '0;
      seq_q <= '0;
      reinit_q <= {2'b00, reinit_first_i};
    end else begin
      phase_q <= !phase_q;
      if (launch && !refuse) begin
        active_q <= 1'b1;
      end
      if (refuse) begin
        seq_q <= seq_q + 1'b1;
        reinit_q[ahead_idx] <= reinit_i;
      end
      if (req.valid) begin
        bin_q <= bin_q + 1'b1;
        if (bin_q == BinBits'(Bins - 1)) begin
          bin_q <= '0;
          active_q <= 1'b0;
          seq_q <= seq_q + 1'b1;
          reinit_q[ahead_idx] <= reinit_i;
        end
      end
      if (rearm_i && (!active_q || bin_q == '0)) begin
        reinit_q[ring_idx_t'(seq_q)] <= 1'b1;
      end
      if (rearm_next_i) begin
        reinit_q[ring_idx_t'(seq_q + 1'b1)] <= 1'b1;
      end
    end
  end

  always_comb begin
    req = '0;
    req.valid = rst_n && active_q && !phase_q;
    req.sop = req.valid && bin_q == '0;
    req.eop = req.valid && bin_q == BinBits'(Bins - 1);
    req.ring_idx = ring_idx_t'(seq_q);
    req.bin = bin_t'(bin_q);
  end

  always_comb begin
    ring = '0;
    for (int i = 0; i < RingDepth; i++) begin
      ring_idx_t offset;
      offset = ring_idx_t'(i) - ring_idx_t'(seq_q);
      ring[i].valid = 1'b1;
      ring[i].reinit = reinit_q[i];
      case (offset)
        2'd1: ring[i].seq = seq_q + 1'b1;
        2'd2: ring[i].seq = seq_q - 2'd2;
        2'd3: ring[i].seq = seq_q - 1'b1;
        default: ring[i].seq = seq_q;
      endcase
      ring[i].cfg.win_length = len_t'(Bins);
      ring[i].cfg.win_offset = 22'd64;
      ring[i].cfg.state_base = '0;
    end
  end

  // Gauge delay, subordinate within AXI4 with zero data, and the device
  rec_wr_t wr;
  axi_req_t axi_req;
  rec_rsp_t rsp;
  stream_events_t events;
  logic idle;
  logic [CountWidth-1:0] reads_accepted;
  logic [CountWidth-1:0] reads_done;
  logic [3:0] r_beat;
  logic [CountWidth-1:0] writes_accepted;
  logic [CountWidth-1:0] b_done;

  jd_stream_formal_bench #(
      .Slots      (Slots),
      .WriteBursts(WriteBursts),
      .MaxWrites  (MaxWrites),
      .MapRamWords(MapRamWords),
      .GaugeDelay (GaugeDelay),
      .CountWidth (CountWidth)
  ) u_bench (
      .clk_i            (clk_i),
      .reset_i          (reset_i),
      .enable_i         (enable_q),
      .ring_i           (ring),
      .req_i            (req),
      .ar_ready_i       (ar_ready_i),
      .aw_ready_i       (aw_ready_i),
      .w_ready_i        (w_ready_i),
      .r_valid_i        (r_valid_i),
      .r_resp_i         (r_resp_i),
      .r_payload_i      (1'b0),
      .r_data_i         (r_data_i),
      .b_valid_i        (b_valid_i),
      .b_resp_i         (b_resp_i),
      .rst_no           (rst_n),
      .wr_o             (wr),
      .axi_req_o        (axi_req),
      .rsp_o            (rsp),
      .events_o         (events),
      .idle_o           (idle),
      .reads_accepted_o (reads_accepted),
      .reads_done_o     (reads_done),
      .r_beat_o         (r_beat),
      .writes_accepted_o(writes_accepted),
      .b_done_o         (b_done)
  );

  // Track raised requests, write attempts and drops
  logic ar_open_q;
  logic aw_open_q;
  logic [CountWidth-1:0] ar_raised_q;
  logic [CountWidth-1:0] aw_raised_q;
  logic [CountWidth-1:0] attempts_q;
  logic [CountWidth-1:0] dropped_q;
  logic [RecReadLatency-1:0] req_hist_q;
  axi_ax_t ar_q;
  axi_ax_t aw_q;
  logic ar_raise;
  logic aw_raise;
  logic [CountWidth-1:0] unwritten;

  assign ar_raise  = axi_req.ar_valid && !ar_open_q;
  assign aw_raise  = axi_req.aw_valid && !aw_open_q;
  assign unwritten = attempts_q - aw_raised_q - dropped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ar_open_q <= 1'b0;
      aw_open_q <= 1'b0;
      ar_raised_q <= '0;
      aw_raised_q <= '0;
      attempts_q <= '0;
      dropped_q <= '0;
      req_hist_q <= '0;
    end else begin
      ar_open_q <= axi_req.ar_valid && !ar_ready_i;
      aw_open_q <= axi_req.aw_valid && !aw_ready_i;
      if (ar_raise) ar_raised_q <= ar_raised_q + 1'b1;
      if (aw_raise) aw_raised_q <= aw_raised_q + 1'b1;
      if (wr.valid && wr.bin[4:0] == 5'd0) attempts_q <= attempts_q + 1'b1;
      if (events.dropped) dropped_q <= dropped_q + 1'b1;
      req_hist_q <= {req_hist_q[RecReadLatency-2:0], req.valid};
    end
    ar_q <= axi_req.ar;
    aw_q <= axi_req.aw;
  end

  // Follow the last pulse whose bin 0 was asked for, one cycle after the request as the read side
  // does. A pulse whose bin 0 request does not follow that pulse's seq comes after a refused launch.
  logic sop_q;
  logic begun_q;
  logic [SeqWidth-1:0] begun_seq_q;
  logic orphan_q;
  logic req_orphan;
  logic [RecReadLatency-1:0] orphan_hist_q;
  tag_t [RecReadLatency-1:0] tag_hist_q;

  assign req_orphan = req.sop ? begun_q && begun_seq_q != seq_q - 1'b1 : orphan_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      sop_q <= 1'b0;
      begun_q <= 1'b0;
      begun_seq_q <= '0;
      orphan_q <= 1'b0;
      refused_q <= 1'b0;
      orphan_hist_q <= '0;
    end else begin
      sop_q <= req.sop;
      if (sop_q) begin
        begun_q <= 1'b1;
        begun_seq_q <= seq_q;
        orphan_q <= begun_q && begun_seq_q != seq_q - 1'b1;
        refused_q <= 1'b0;
      end
      if (refuse) refused_q <= 1'b1;
      orphan_hist_q <= {orphan_hist_q[RecReadLatency-2:0], req.valid && req_orphan};
    end
    tag_hist_q <= {tag_hist_q[RecReadLatency-2:0], tag_t'(seq_q - 1'b1)};
  end

  // Invariants for induction, which read the device's own auxiliary state
`ifdef FORMAL
  // Link the subordinate's counts to the device's queues, so that induction starts only from
  // states that a reset can reach
  localparam int ReadPtrWidth = $clog2(Slots) + 1;
  localparam int WritePtrWidth = $clog2(WriteBursts + MaxWrites) + 1;
  localparam int WriteEntries = 1 << (WritePtrWidth - 1);

  logic [ReadPtrWidth-1:0] reads_open;
  logic [WritePtrWidth-1:0] writes_open;
  logic [WritePtrWidth-1:0] w_open;
  logic [WritePtrWidth-1:0] writes_held;
  logic [CountWidth-1:0] unwritten_held;
  logic first_held;

  assign reads_open = u_bench.u_dut.u_read.alloc_ptr_q - u_bench.u_dut.u_read.arr_ptr_q;
  assign writes_open = u_bench.u_dut.u_write.aw_ptr_q - u_bench.u_dut.u_write.res_ptr_q;
  assign w_open = u_bench.u_dut.u_write.wd_ptr_q - u_bench.u_dut.u_write.res_ptr_q;
  assign writes_held = u_bench.u_dut.u_write.col_ptr_q - u_bench.u_dut.u_write.aw_ptr_q;
  assign first_held = u_bench.u_dut.u_write.wr_q.valid && u_bench.u_dut.u_write.wr_q.bin[4:0] == '0;
  assign unwritten_held = CountWidth'(first_held) + CountWidth'(writes_held) +
      CountWidth'(u_bench.u_dut.u_write.drop_q) + CountWidth'(u_bench.u_dut.u_write.dropped_q) +
      CountWidth'(aw_raise);

  // Records in flight, oldest first: the last one the write side took, its input register and
  // the gauge delay line. Each follows the one before in the bin stream, one every two cycles,
  // and the request generator follows the newest.
  localparam int Chain = GaugeDelay + 2;

  logic [Chain-1:0] chain_valid;
  logic [Chain-1:0] chain_sop;
  logic [Chain-1:0] chain_eop;
  logic [Chain-1:0][BinWidth-1:0] chain_bin;
  logic [Chain-1:0][RingIdxWidth-1:0] chain_idx;
  logic [Chain-1:0] chain_ok;
  logic chain_end_ok;
  logic gap;

  // A refused launch lies between the last pulse asked for and the next, or just before the pulse
  // being asked for
  assign gap = refused_q || orphan_q;

  always_comb begin
    logic seen;
    logic [BinWidth-1:0] last_bin;
    ring_idx_t last_idx;

    chain_valid[0] = u_bench.u_dut.u_write.aux_rec_q;
    chain_sop[0] = 1'b0;
    chain_eop[0] = 1'b0;
    chain_bin[0] = u_bench.u_dut.u_write.aux_rec_bin_q;
    chain_idx[0] = ring_idx_t'(u_bench.u_dut.u_write.aux_rec_seq_q);
    chain_valid[1] = u_bench.u_dut.u_write.wr_q.valid;
    chain_sop[1] = u_bench.u_dut.u_write.wr_q.sop;
    chain_eop[1] = u_bench.u_dut.u_write.wr_q.eop;
    chain_bin[1] = u_bench.u_dut.u_write.wr_q.bin;
    chain_idx[1] = u_bench.u_dut.u_write.wr_q.ring_idx;
    for (int i = 0; i < GaugeDelay; i++) begin
      chain_valid[2+i] = u_bench.delay_q[GaugeDelay-1-i].valid;
      chain_sop[2+i] = u_bench.delay_q[GaugeDelay-1-i].sop;
      chain_eop[2+i] = u_bench.delay_q[GaugeDelay-1-i].eop;
      chain_bin[2+i] = u_bench.delay_q[GaugeDelay-1-i].bin;
      chain_idx[2+i] = u_bench.delay_q[GaugeDelay-1-i].ring_idx;
    end

    seen = chain_valid[0];
    last_bin = chain_bin[0];
    last_idx = chain_idx[0];
    chain_ok[0] = !seen || chain_bin[0] < BinWidth'(Bins);
    for (int i = 1; i < Chain; i++) begin
      chain_ok[i] = 1'b1;
      if (chain_valid[i]) begin
        // Age of entry i is Chain - i cycles, and requests are made only with the phase low
        chain_ok[i] = phase_q == 1'((Chain - i) % 2) && chain_sop[i] == (chain_bin[i] == '0) &&
            chain_eop[i] == (chain_bin[i] == BinWidth'(Bins - 1)) &&
            chain_bin[i] < BinWidth'(Bins);
        if (chain_bin[i] == '0) begin
          chain_ok[i] &= !seen || (last_bin == BinWidth'(Bins - 1) && (chain_idx[i] == last_idx + 1'b1 ||
                                   (gap && chain_idx[i] == last_idx + 2'd2)));
        end else begin
          chain_ok[i] &= seen && chain_bin[i] == last_bin + 1'b1 && chain_idx[i] == last_idx;
        end
        seen = 1'b1;
        last_bin = chain_bin[i];
        last_idx = chain_idx[i];
      end
    end

    if (bin_q == '0) begin
      chain_end_ok = !seen || (last_bin == BinWidth'(Bins - 1) &&
                               last_idx == ring_idx_t'(seq_q - 1'b1 - SeqWidth'(refused_q)));
    end else begin
      chain_end_ok = seen && last_bin == BinWidth'(bin_q - 1'b1) && last_idx == ring_idx_t'(seq_q);
    end
  end

  // Prefetch slots not yet used hold reads of the pulse being asked for or the one after it
  logic [Slots-1:0] slot_ok;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      logic [ReadPtrWidth-2:0] slot;
      logic [TagWidth-1:0] tag;
      slot = u_bench.u_dut.u_read.use_ptr_q[ReadPtrWidth-2:0] + (ReadPtrWidth - 1)'(i);
      tag = u_bench.u_dut.u_read.slot_seq_q[slot];
      slot_ok[i] = (ReadPtrWidth'(i) >= u_bench.u_dut.u_read.use_dist) ||
          (u_bench.u_dut.u_read.cur_valid_q &&
           (tag == TagWidth'(u_bench.u_dut.u_read.cur_seq_q) ||
            tag == TagWidth'(u_bench.u_dut.u_read.cur_seq_q + 1'b1)) &&
           u_bench.u_dut.u_read.slot_burst_q[slot] < BurstIndexWidth'(Bins / RecordsPerBurst));
    end
  end

  logic [WriteEntries-1:0] queue_seq_ok;

  always_comb begin
    for (int i = 0; i < WriteEntries; i++) begin
      queue_seq_ok[i] = !u_bench.u_dut.u_write.q_valid_q[i] || u_bench.u_dut.u_write.q_seq_q[i] <= seq_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (seq_q <= SeqWidth'(PulseLimit));
      assert (!active_q || seq_q < SeqWidth'(PulseLimit));
      assert (bin_q < BinBits'(Bins));
      assert (active_q || bin_q == '0);
      assert (ar_raised_q + CountWidth'(ar_raise) == reads_accepted + CountWidth'(axi_req.ar_valid));
      assert (reads_accepted - reads_done <= CountWidth'(Slots) - CountWidth'(axi_req.ar_valid));
      assert (reads_open == ReadPtrWidth'(reads_accepted - reads_done + CountWidth'(axi_req.ar_valid)));
      assert (r_beat == u_bench.u_dut.u_read.arr_beat_q);
      assert (aw_raised_q + CountWidth'(aw_raise) == writes_accepted + CountWidth'(axi_req.aw_valid));
      assert (writes_accepted - b_done <= CountWidth'(MaxWrites) - CountWidth'(axi_req.aw_valid));
      assert (writes_open == WritePtrWidth'(writes_accepted - b_done + CountWidth'(axi_req.aw_valid)));
      assert (u_bench.u_axi.w_last_q - b_done <= CountWidth'(MaxWrites));
      assert (w_open == WritePtrWidth'(u_bench.u_axi.w_last_q - b_done));
      assert (unwritten == unwritten_held);

      // Sequence numbers held in the device belong to pulses already launched, which never wrap
      assert (!u_bench.u_dut.u_write.aux_rec_q || u_bench.u_dut.u_write.aux_rec_seq_q <= seq_q);
      assert (!u_bench.u_dut.u_write.last_valid_q || u_bench.u_dut.u_write.last_seq_q <= seq_q);
      assert (!u_bench.u_dut.u_write.aux_awed_q || u_bench.u_dut.u_write.aux_aw_seq_q <= seq_q);
      assert (u_bench.u_dut.u_write.wr_seq_q <= seq_q);
      assert (&queue_seq_ok);

      // The read side's pulse is the last one whose bin 0 it was asked for, with its successor's
      // seq and the mark of a pulse after a refused launch
      assert (u_bench.u_dut.u_read.cur_valid_q == begun_q);
      if (begun_q) begin
        assert (u_bench.u_dut.u_read.cur_seq_q == begun_seq_q);
        assert (u_bench.u_dut.u_read.cur_next_seq_q == begun_seq_q + 1'b1);
        assert (begun_seq_q < seq_q || (active_q && begun_seq_q == seq_q));
      end
      assert (u_bench.u_dut.u_read.cur_orphan_q == orphan_q);
      assert (!orphan_q || begun_q);
      assert (!u_bench.u_dut.u_write.aux_rec_q || begun_q);
      assert (!u_bench.u_dut.u_write.wr_q.valid || begun_q);
      if (active_q && (bin_q > 1 || (bin_q == 1 && !phase_q))) begin
        assert (begun_q && begun_seq_q == seq_q);
      end else begin
        assert (!begun_q || begun_seq_q == seq_q - 1'b1 - SeqWidth'(refused_q));
      end
      assert (!refused_q || !active_q || bin_q < 2);
      assert (!sop_q || (active_q && bin_q == 1 && phase_q));

      // The mark travels with each request through the read-out stages
      assert (!u_bench.u_dut.u_read.ro2_q.valid ||
              u_bench.u_dut.u_read.ro2_q.orphan == orphan_hist_q[1]);
      assert (!u_bench.u_dut.u_read.ro3_q.valid ||
              u_bench.u_dut.u_read.ro3_q.orphan == orphan_hist_q[2]);
      assert (!u_bench.u_dut.u_read.ro4_q.valid ||
              u_bench.u_dut.u_read.ro4_q.orphan == orphan_hist_q[3]);
      assert (!u_bench.u_dut.u_read.ro5_q.valid ||
              u_bench.u_dut.u_read.ro5_q.orphan == orphan_hist_q[4]);
      assert (!(u_bench.u_dut.u_read.rsp6_q.valid && orphan_hist_q[5] &&
                u_bench.u_dut.u_read.rsp6_q.status == REC_HIT));
      assert (!(u_bench.u_dut.u_read.rsp7_q.valid && orphan_hist_q[6] &&
                u_bench.u_dut.u_read.rsp7_q.status == REC_HIT));

      // The read pointer and the last read and request belong to the pulse being asked for or the
      // one after it
      assert (!u_bench.u_dut.u_read.cur_valid_q ||
              u_bench.u_dut.u_read.cur_idx_q == ring_idx_t'(u_bench.u_dut.u_read.cur_seq_q));
      assert (!u_bench.u_dut.u_read.cur_valid_q ||
              u_bench.u_dut.u_read.cur_reinit_q == reinit_q[u_bench.u_dut.u_read.cur_idx_q]);
      assert (!u_bench.u_dut.u_read.cur_valid_q || u_bench.u_dut.u_read.rd_valid_q);
      if (u_bench.u_dut.u_read.rd_valid_q) begin
        assert (u_bench.u_dut.u_read.cur_valid_q);
        assert (u_bench.u_dut.u_read.rd_seq_q == u_bench.u_dut.u_read.cur_seq_q ||
                u_bench.u_dut.u_read.rd_seq_q == u_bench.u_dut.u_read.cur_seq_q + 1'b1);
        assert (u_bench.u_dut.u_read.rd_idx_q == ring_idx_t'(u_bench.u_dut.u_read.rd_seq_q));
        assert (!u_bench.u_dut.u_read.rd_reinit_q || reinit_q[u_bench.u_dut.u_read.rd_idx_q]);
        assert (u_bench.u_dut.u_read.rd_seq_q != u_bench.u_dut.u_read.cur_seq_q ||
                u_bench.u_dut.u_read.rd_reinit_q == reinit_q[u_bench.u_dut.u_read.rd_idx_q]);
        assert (u_bench.u_dut.u_read.rd_burst_q <= u_bench.u_dut.u_read.rd_count_q);
        assert (u_bench.u_dut.u_read.rd_count_q <= 3'(Bins / RecordsPerBurst));
        assert (u_bench.u_dut.u_read.rd_reinit_q ||
                u_bench.u_dut.u_read.rd_count_q == 3'(Bins / RecordsPerBurst));
        assert (u_bench.u_dut.u_read.rd_base_q == '0);
      end
      assert (!u_bench.u_dut.u_read.aux_issued_q || (u_bench.u_dut.u_read.cur_valid_q &&
              u_bench.u_dut.u_read.aux_issue_seq_q <= u_bench.u_dut.u_read.cur_seq_q + 1'b1));
      assert (!u_bench.u_dut.u_read.aux_issued_q ||
              u_bench.u_dut.u_read.aux_issue_burst_q < 3'(Bins / RecordsPerBurst));
      assert (&slot_ok);
      // Reads of a pulse that an ARM rewrote before its bin 0 are abandoned by its flush
      assert (!(u_bench.u_dut.u_read.rd_valid_q && u_bench.u_dut.u_read.rd_reinit_q &&
                u_bench.u_dut.u_read.aux_issued_q &&
                u_bench.u_dut.u_read.aux_issue_seq_q == u_bench.u_dut.u_read.rd_seq_q &&
                u_bench.u_dut.u_read.rd_seq_q == u_bench.u_dut.u_read.cur_seq_q) ||
              u_bench.u_dut.u_read.use_dist == '0);
      assert (!u_bench.u_dut.u_read.aux_issued_q ||
              u_bench.u_dut.u_read.aux_issue_seq_q != u_bench.u_dut.u_read.cur_seq_q ||
              !reinit_q[ring_idx_t'(u_bench.u_dut.u_read.aux_issue_seq_q)] ||
              u_bench.u_dut.u_read.use_dist == '0);
      assert (u_bench.u_dut.u_read.use_dist == '0 ||
              u_bench.u_dut.u_read.aux_issue_seq_q == u_bench.u_dut.u_read.cur_seq_q ||
              u_bench.u_dut.u_read.aux_issue_seq_q == u_bench.u_dut.u_read.cur_seq_q + 1'b1);
      assert (!u_bench.u_dut.u_read.aux_asked_q || (u_bench.u_dut.u_read.cur_valid_q &&
              u_bench.u_dut.u_read.aux_asked_seq_q <= u_bench.u_dut.u_read.cur_seq_q));
      assert (!(u_bench.u_dut.u_read.aux_issued_q && u_bench.u_dut.u_read.rd_valid_q) ||
              u_bench.u_dut.u_read.aux_issue_seq_q <= u_bench.u_dut.u_read.rd_seq_q);

      // Records in flight follow the bin stream
      assert (&chain_ok);
      assert (chain_end_ok);
      assert (!u_bench.u_dut.u_write.aux_rec_q || u_bench.u_dut.u_write.aux_rec_seq_q == seq_q ||
              u_bench.u_dut.u_write.aux_rec_seq_q == seq_q - 1'b1 ||
              (gap && u_bench.u_dut.u_write.aux_rec_seq_q == seq_q - 2'd2));
      assert (!u_bench.u_dut.u_write.aux_rec_q ||
              u_bench.u_dut.u_write.wr_seq_q == u_bench.u_dut.u_write.aux_rec_seq_q);
    end
  end
`endif

  // Keep one steady pulse stream for the write sanity check, which needs the most steps
`ifdef SANITY_WRITES
  always_comb assume (!reset_i && !drain_i && start_i);
`endif

  // Keep the pulse stream steady and the subordinate quick for the search of the pulse after a
  // refused launch, whose first record read from memory is answered about 270 cycles after reset
`ifdef REACH_REFUSED
  always_comb begin
    assume (!reset_i && !drain_i && start_i && !rearm_i && !rearm_next_i);
    assume (ar_ready_i && aw_ready_i && w_ready_i && r_resp_i == '0 && b_resp_i == '0);
    assume (r_valid_i == (reads_accepted != reads_done));
    assume (b_valid_i == (writes_accepted != b_done && u_bench.u_axi.w_last_q != b_done));
  end
`endif

  // Properties
  always_comb begin
    if (rst_n) begin
      // Outstanding bounds
      assert (ar_raised_q - reads_done <= CountWidth'(Slots));
      assert (writes_accepted - b_done <= CountWidth'(MaxWrites));

      // Requests held until accepted
      if (ar_open_q) assert (axi_req.ar_valid && axi_req.ar == ar_q);
      if (aw_open_q) assert (axi_req.aw_valid && axi_req.aw == aw_q);

      // Fixed response latency
      assert (rsp.valid == req_hist_q[RecReadLatency-1]);
`ifdef FORMAL
      assert (req_hist_q == u_bench.u_dut.u_read.aux_req_pipe_q);
`endif

      // Every bin not served from memory is counted as late, skipped, stale or read error
      assert (events.late == (rsp.valid && rsp.status == REC_LATE));
      assert (events.skipped == (rsp.valid && rsp.status == REC_SKIPPED));
      assert (events.stale == (rsp.valid && rsp.status == REC_STALE));
      assert (events.rerr_bin == (rsp.valid && rsp.status == REC_RERR));

      // Every write attempt is issued on AW once or counted as dropped once, and none is left
      // when the drain is complete
      assert (unwritten <= CountWidth'(WriteBursts + 3));
      if (idle) assert (unwritten == '0);

      // Deliberately false, to show that reads, writes, drops and failed writes take place, and that
      // a record read for the pulse after a refused launch can carry the tag it expects
`ifdef SANITY_READS
      assert (ar_raised_q < 7'd2);
`endif
`ifdef SANITY_WRITES
      assert (writes_accepted == '0);
`endif
`ifdef REACH_DROP
      assert (!events.dropped);
`endif
`ifdef REACH_BERR
      assert (!events.berr);
`endif
`ifdef REACH_REFUSED
      assert (!(rsp.valid && orphan_hist_q[RecReadLatency-1] && rsp.status == REC_STALE &&
                rsp.record.tag == tag_hist_q[RecReadLatency-1]));
`endif
    end
  end

  // No record is a hit in the pulse after a refused launch, whatever the memory returns
  a_refused_no_hit :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !(rsp.valid && orphan_hist_q[RecReadLatency-1] && rsp.status == REC_HIT));

endmodule
