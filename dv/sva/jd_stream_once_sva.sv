// State streamer exactly-once assertions

module jd_stream_once_sva #(
    parameter int unsigned AddrWait = 16,
    parameter int unsigned WriteStall = 2,
    parameter int unsigned WriteCredit = 533,
    parameter int unsigned ReadLatency = 800,
    parameter int unsigned BLatency = 64,
    parameter int unsigned WriteBursts = 16
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   enable_i,
    input jd_pkg::ring_t          ring_i,
    input jd_pkg::rec_req_t       rec_req_i,
    input jd_pkg::rec_rsp_t       rec_rsp_o,
    input jd_pkg::rec_wr_t        rec_wr_i,
    input jd_pkg::axi_req_t       axi_req_o,
    input jd_pkg::axi_rsp_t       axi_rsp_i,
    input jd_pkg::stream_events_t stream_events_o,
    input logic                   idle_o
);

  import jd_pkg::*;

  localparam int unsigned BurstBeats = 16;
  localparam int unsigned CountWidth = 32;

  typedef logic [CountWidth-1:0] count_t;

  // Handshakes
  logic ar_take;
  logic aw_take;
  logic w_take;
  logic w_last_take;
  logic r_take;
  logic b_take;

  assign ar_take = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign aw_take = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_take = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign w_last_take = w_take && axi_req_o.w.last;
  assign r_take = axi_rsp_i.r_valid && axi_req_o.r_ready;
  assign b_take = axi_rsp_i.b_valid && axi_req_o.b_ready;

  // Count cycles, reads, writes and responses
  count_t now_q;
  count_t reads_accepted_q;
  count_t reads_done_q;
  count_t writes_accepted_q;
  count_t w_done_q;
  count_t b_done_q;
  logic [3:0] r_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      reads_accepted_q <= '0;
      reads_done_q <= '0;
      writes_accepted_q <= '0;
      w_done_q <= '0;
      b_done_q <= '0;
      r_beat_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (ar_take) reads_accepted_q <= reads_accepted_q + 1'b1;
      if (aw_take) writes_accepted_q <= writes_accepted_q + 1'b1;
      if (w_last_take) w_done_q <= w_done_q + 1'b1;
      if (b_take) b_done_q <= b_done_q + 1'b1;
      if (r_take) begin
        r_beat_q <= r_beat_q + 1'b1;
        if (r_beat_q == 4'(BurstBeats - 1)) reads_done_q <= reads_done_q + 1'b1;
      end
    end
  end

  // Remember when each read was accepted and when the previous read ended
  count_t ar_time_q[$];
  count_t read_start;
  count_t last_read_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_time_q.delete();
      last_read_end_q <= '0;
    end else begin
      if (ar_take) ar_time_q.push_back(now_q);
      if (r_take && r_beat_q == 4'(BurstBeats - 1)) begin
        last_read_end_q <= now_q;
        if (ar_time_q.size() > 0) void'(ar_time_q.pop_front());
      end
    end
  end

  always_comb begin
    read_start = '0;
    if (ar_time_q.size() > 0) begin
      read_start = ar_time_q[0] > last_read_end_q ? ar_time_q[0] : last_read_end_q;
    end
  end

  // Check the memory side against the bounds
  logic [CountWidth-1:0] ar_wait_q;
  logic [CountWidth-1:0] aw_wait_q;
  logic signed [CountWidth:0] w_credit_q;
  logic [CountWidth-1:0] b_age_q;
  logic b_owed;
  logic read_behind;
  logic bounds_kept_q;
  count_t bounds_broken_at_q;

  assign b_owed = (writes_accepted_q != b_done_q) && (w_done_q != b_done_q);
  assign read_behind = (reads_accepted_q != reads_done_q) && !axi_rsp_i.r_valid &&
      (now_q > read_start + ReadLatency + 2 * r_beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q <= '0;
      aw_wait_q <= '0;
      w_credit_q <= (CountWidth + 1)'(WriteCredit);
      b_age_q <= '0;
      bounds_kept_q <= 1'b1;
      bounds_broken_at_q <= '0;
    end else begin
      ar_wait_q <= (axi_req_o.ar_valid && !axi_rsp_i.ar_ready) ? ar_wait_q + 1'b1 : '0;
      aw_wait_q <= (axi_req_o.aw_valid && !axi_rsp_i.aw_ready) ? aw_wait_q + 1'b1 : '0;
      if (w_take) begin
        w_credit_q <= (w_credit_q + WriteStall > WriteCredit) ? (CountWidth + 1)'(WriteCredit) :
            w_credit_q + WriteStall;
      end else if (axi_req_o.w_valid) begin
        w_credit_q <= w_credit_q - 1'b1;
      end
      b_age_q <= (b_owed && !b_take) ? b_age_q + 1'b1 : '0;
      if (bounds_kept_q && ((ar_wait_q > AddrWait) || (aw_wait_q > AddrWait) || (w_credit_q < 0) ||
                            read_behind || (b_owed && !axi_rsp_i.b_valid && b_age_q > BLatency))) begin
        bounds_kept_q <= 1'b0;
        bounds_broken_at_q <= now_q;
      end
    end
  end

  // Check from the first reinitialized pulse after reset, while enabled and within the bounds
  logic armed_q;
  logic stopped_q;
  logic cur_reinit_q;
  logic req_reinit;
  logic [RecReadLatency-1:0] rsp_checked_q;
  logic [RecReadLatency-1:0] rsp_reinit_q;
  count_t checked_q;
  logic checking;
  logic events_checked_q;

  assign checking   = rsp_checked_q[RecReadLatency-1] && bounds_kept_q && !stopped_q;
  assign req_reinit = rec_req_i.sop ? ring_i[rec_req_i.ring_idx].reinit : cur_reinit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      stopped_q <= 1'b0;
      cur_reinit_q <= 1'b0;
      rsp_checked_q <= '0;
      rsp_reinit_q <= '0;
      checked_q <= '0;
    end else begin
      if (!enable_i) stopped_q <= 1'b1;
      if (rec_req_i.valid && rec_req_i.sop) begin
        cur_reinit_q <= ring_i[rec_req_i.ring_idx].reinit;
        if (ring_i[rec_req_i.ring_idx].reinit && enable_i) armed_q <= 1'b1;
      end
      rsp_checked_q <= {
        rsp_checked_q[RecReadLatency-2:0],
        rec_req_i.valid && enable_i && !stopped_q && (armed_q || (rec_req_i.sop && req_reinit))
      };
      rsp_reinit_q <= {rsp_reinit_q[RecReadLatency-2:0], req_reinit};
      if (rec_rsp_o.valid && checking) checked_q <= checked_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) events_checked_q <= 1'b0;
    else events_checked_q <= armed_q && bounds_kept_q && !stopped_q;
  end

  // Every bin of a pulse that is not reinitialized is read from memory
  a_once_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checking && rec_rsp_o.valid && !rsp_reinit_q[RecReadLatency-1] |->
      rec_rsp_o.status inside {REC_HIT, REC_STALE, REC_RERR})
  else $error("%m: a_once_read");

  // No late or skipped bin and no dropped burst
  a_once_no_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checking |-> !stream_events_o.late && !stream_events_o.skipped)
  else $error("%m: a_once_no_late");

  a_once_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      events_checked_q && bounds_kept_q && !stopped_q |-> !stream_events_o.dropped)
  else $error("%m: a_once_no_drop");

  // Count write attempts, AWs raised and drops, whatever the memory does
  logic aw_open_q;
  logic aw_raise;
  logic attempt;
  logic attempt_q;
  count_t attempts_q;
  count_t aw_raised_q;
  count_t drops_q;
  count_t unwritten;

  assign aw_raise = axi_req_o.aw_valid && !aw_open_q;
  assign attempt = rec_wr_i.valid && (rec_wr_i.bin[4:0] == 5'd0);
  assign unwritten = attempts_q - aw_raised_q - drops_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= 1'b0;
      attempt_q <= 1'b0;
      attempts_q <= '0;
      aw_raised_q <= '0;
      drops_q <= '0;
    end else begin
      aw_open_q <= axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
      attempt_q <= attempt;
      if (attempt) attempts_q <= attempts_q + 1'b1;
      if (aw_raise) aw_raised_q <= aw_raised_q + 1'b1;
      if (stream_events_o.dropped) drops_q <= drops_q + 1'b1;
    end
  end

  // Every write attempt is issued on AW once or counted as dropped once, and none is left once
  // the drain has ended. A record can still come from the gauge after IDLE, so the attempt that
  // it starts is allowed in its first cycle.
  a_write_accounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unwritten <= count_t'(WriteBursts + 3))
  else $error("%m: a_write_accounted");

  a_write_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> unwritten == count_t'(attempt_q))
  else $error("%m: a_write_drained");

  // Report how much was checked, so that a run outside the bounds is seen as such
  final begin
    if (bounds_kept_q) begin
      $display("jd_stream_once_sva: bounds kept, %0d responses checked", checked_q);
    end else begin
      $display("jd_stream_once_sva: bounds broken at cycle %0d, %0d responses checked before",
               bounds_broken_at_q, checked_q);
    end
  end

endmodule

bind jd_state_streamer jd_stream_once_sva #(
    .WriteBursts(WriteBursts)
) u_stream_once_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (enable_i),
    .ring_i         (ring_i),
    .rec_req_i      (rec_req_i),
    .rec_rsp_o      (rec_rsp_o),
    .rec_wr_i       (rec_wr_i),
    .axi_req_o      (axi_req_o),
    .axi_rsp_i      (axi_rsp_i),
    .stream_events_o(stream_events_o),
    .idle_o         (idle_o)
);
