// State streamer

module jd_state_streamer #(
    parameter int unsigned Slots = 32,
    parameter int unsigned WriteBursts = 16,
    parameter int unsigned MaxWrites = 32,
    parameter int unsigned MapRamWords = 256
) (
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

  import jd_pkg::*;

  localparam int unsigned SlotWidth = $clog2(Slots);

  logic res_valid;
  logic [SeqWidth-1:0] res_seq;
  logic [BurstIndexWidth:0] res_burst;
  logic map_lookup;
  logic [BurstIndexWidth-1:0] map_lookup_idx;
  logic [SlotWidth-1:0] map_lookup_slot;
  logic map_idle;
  logic map_room;
  logic map_answer;
  logic [SlotWidth-1:0] map_answer_slot;
  logic map_answer_bit;
  logic map_drop;
  logic [BurstIndexWidth-1:0] map_drop_idx;
  logic map_fail;
  logic [BurstIndexWidth-1:0] map_fail_idx;
  logic map_clear;
  logic [BurstIndexWidth-1:0] map_clear_idx;
  logic read_idle;
  logic write_idle;
  logic idle_q;

  // Read side
  jd_stream_read #(
      .Slots(Slots)
  ) u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable_i),
      .ring_i           (ring_i),
      .rec_req_i        (rec_req_i),
      .rec_rsp_o        (rec_rsp_o),
      .ar_valid_o       (axi_req_o.ar_valid),
      .ar_o             (axi_req_o.ar),
      .r_ready_o        (axi_req_o.r_ready),
      .ar_ready_i       (axi_rsp_i.ar_ready),
      .r_valid_i        (axi_rsp_i.r_valid),
      .r_id_i           (axi_rsp_i.r_id),
      .r_data_i         (axi_rsp_i.r_data),
      .r_error_i        (axi_rsp_i.r_resp[1]),
      .r_last_i         (axi_rsp_i.r_last),
      .res_valid_i      (res_valid),
      .res_seq_i        (res_seq),
      .res_burst_i      (res_burst),
      .map_lookup_o     (map_lookup),
      .map_idx_o        (map_lookup_idx),
      .map_slot_o       (map_lookup_slot),
      .map_idle_i       (map_idle),
      .map_answer_i     (map_answer),
      .map_answer_slot_i(map_answer_slot),
      .map_answer_bit_i (map_answer_bit),
      .late_o           (stream_events_o.late),
      .skipped_o        (stream_events_o.skipped),
      .stale_o          (stream_events_o.stale),
      .rerr_bin_o       (stream_events_o.rerr_bin),
      .rerr_o           (stream_events_o.rerr),
      .idle_o           (read_idle)
  );

  // Write side
  jd_stream_write #(
      .BufBursts     (WriteBursts),
      .MaxOutstanding(MaxWrites)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .ring_i         (ring_i),
      .rec_wr_i       (rec_wr_i),
      .aw_valid_o     (axi_req_o.aw_valid),
      .aw_o           (axi_req_o.aw),
      .w_valid_o      (axi_req_o.w_valid),
      .w_o            (axi_req_o.w),
      .b_ready_o      (axi_req_o.b_ready),
      .aw_ready_i     (axi_rsp_i.aw_ready),
      .w_ready_i      (axi_rsp_i.w_ready),
      .b_valid_i      (axi_rsp_i.b_valid),
      .b_id_i         (axi_rsp_i.b_id),
      .b_error_i      (axi_rsp_i.b_resp[1]),
      .map_room_i     (map_room),
      .map_drop_o     (map_drop),
      .map_drop_idx_o (map_drop_idx),
      .map_fail_o     (map_fail),
      .map_fail_idx_o (map_fail_idx),
      .map_clear_o    (map_clear),
      .map_clear_idx_o(map_clear_idx),
      .res_valid_o    (res_valid),
      .res_seq_o      (res_seq),
      .res_burst_o    (res_burst),
      .dropped_o      (stream_events_o.dropped),
      .berr_o         (stream_events_o.berr),
      .idle_o         (write_idle)
  );

  // Failed-write map
  jd_stream_fail_map #(
      .Bursts   (1 << BurstIndexWidth),
      .SlotWidth(SlotWidth),
      .RamWords (MapRamWords)
  ) u_fail_map (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .drop_i        (map_drop),
      .drop_idx_i    (map_drop_idx),
      .fail_i        (map_fail),
      .fail_idx_i    (map_fail_idx),
      .clear_i       (map_clear),
      .clear_idx_i   (map_clear_idx),
      .room_o        (map_room),
      .idle_o        (map_idle),
      .lookup_i      (map_lookup),
      .lookup_idx_i  (map_lookup_idx),
      .lookup_slot_i (map_lookup_slot),
      .answer_valid_o(map_answer),
      .answer_slot_o (map_answer_slot),
      .answer_bit_o  (map_answer_bit)
  );

  // Drain complete
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !enable_i && read_idle && write_idle && map_idle;
    end
  end

  assign idle_o = idle_q;

  // Assertions
`ifndef SYNTHESIS
  `define JD_SS_ASSERT(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s", `"name`");

  // Each slot that waits for its map bit has one lookup in the map's stages
  logic [Slots-1:0] aux_in_map;
  logic aux_map_distinct;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      aux_in_map[s] = (u_fail_map.lookup_q.valid && (u_fail_map.lookup_q.slot == SlotWidth'(s))) ||
          (u_fail_map.probe_q.valid && (u_fail_map.probe_q.slot == SlotWidth'(s))) ||
          (u_fail_map.answer_valid_q && (u_fail_map.answer_slot_q == SlotWidth'(s)));
    end
    aux_map_distinct = !(u_fail_map.lookup_q.valid && u_fail_map.probe_q.valid &&
                         (u_fail_map.lookup_q.slot == u_fail_map.probe_q.slot)) &&
        !(u_fail_map.lookup_q.valid && u_fail_map.answer_valid_q &&
          (u_fail_map.lookup_q.slot == u_fail_map.answer_slot_q)) &&
        !(u_fail_map.probe_q.valid && u_fail_map.answer_valid_q &&
          (u_fail_map.probe_q.slot == u_fail_map.answer_slot_q));
  end

  `JD_SS_ASSERT(a_map_wait, u_read.aux_map_wait_q == aux_in_map)
  `JD_SS_ASSERT(a_map_distinct, aux_map_distinct)

  // B responses and discards are granted only with room in the map's queue
  `JD_SS_ASSERT(a_map_room, u_write.b_ready_q == u_fail_map.room_q)

  `undef JD_SS_ASSERT

  // Left out of the formal harnesses, whose front end takes no loop over a memory
`ifndef FORMAL
  // Pulse n's attempt for the burst has been made and is no longer in the write queue
  logic ar_issue;
  logic [SeqWidth-1:0] ar_prev_seq;
  logic [BurstIndexWidth-1:0] ar_burst;
  logic [SeqWidth-1:0] attempt_dist;
  logic attempt_made;
  logic attempt_open;

  assign ar_issue = u_read.issue;
  assign ar_prev_seq = u_read.rd_prev_seq_q;
  assign ar_burst = u_read.rd_burst_q[BurstIndexWidth-1:0];
  assign attempt_dist = u_write.last_seq_q - ar_prev_seq;
  assign attempt_made = u_write.last_valid_q && (((attempt_dist != '0) && !attempt_dist[SeqWidth-1]) ||
      ((attempt_dist == '0) && (u_write.last_burst_q >= ar_burst)));

  always_comb begin
    attempt_open = 1'b0;
    for (int i = 0; i < $size(u_write.q_seq_q); i++) begin
      if (u_write.q_valid_q[i] && (u_write.q_seq_q[i] == ar_prev_seq) &&
          (u_write.q_burst_q[i] == ar_burst)) begin
        attempt_open = 1'b1;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!ar_issue || (attempt_made && !attempt_open)))
  else $error("%m: a_read_after_write");
`endif
`endif

endmodule
