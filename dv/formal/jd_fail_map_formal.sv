// Failed-write map formal harness

module jd_fail_map_formal (
    input logic       clk_i,
    input logic       drop_i,
    input logic [6:0] drop_idx_i,
    input logic       resolve_i,
    input logic       resolve_set_i,
    input logic [6:0] resolve_idx_i,
    input logic       lookup_i,
    input logic [6:0] lookup_idx_i,
    input logic [4:0] lookup_slot_i,
    input logic [6:0] watch_idx_i
);

  localparam int Bursts = 128;
  localparam int IndexWidth = 7;
  localparam int SlotWidth = 5;
  localparam int Latency = 3;
  localparam int DropGap = 4;

  // Hold reset for the first two cycles
  logic [1:0] reset_count = '0;
  logic rst_n;
  always_ff @(posedge clk_i) if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  assign rst_n = reset_count == 2'd3;

  // Device under proof
  logic fail;
  logic clear;
  logic room;
  logic idle;
  logic answer_valid;
  logic [SlotWidth-1:0] answer_slot;
  logic answer_bit;

  assign fail  = resolve_i && resolve_set_i;
  assign clear = resolve_i && !resolve_set_i;

  jd_stream_fail_map #(
      .Bursts   (Bursts),
      .SlotWidth(SlotWidth),
      .RamWords (Bursts / 64)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .drop_i        (drop_i),
      .drop_idx_i    (drop_idx_i),
      .fail_i        (fail),
      .fail_idx_i    (resolve_idx_i),
      .clear_i       (clear),
      .clear_idx_i   (resolve_idx_i),
      .room_o        (room),
      .idle_o        (idle),
      .lookup_i      (lookup_i),
      .lookup_idx_i  (lookup_idx_i),
      .lookup_slot_i (lookup_slot_i),
      .answer_valid_o(answer_valid),
      .answer_slot_o (answer_slot),
      .answer_bit_o  (answer_bit)
  );

  // Write side rules: BREADY registered from room, drops at least four cycles apart
  logic ready_q;
  logic [2:0] drop_gap_q;
  logic [IndexWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      drop_gap_q <= '0;
    end else begin
      ready_q <= room;
      if (drop_i) drop_gap_q <= 3'(DropGap - 1);
      else if (drop_gap_q != '0) drop_gap_q <= drop_gap_q - 1'b1;
    end
    watch_q <= watch_idx_i;
  end

  always_comb begin
    if (rst_n) begin
      if (resolve_i) assume (ready_q);
      if (drop_i) assume (drop_gap_q == '0);
      if (lookup_i) assume (idle);
      assume (watch_idx_i == watch_q);

`ifndef INDUCTION
      // Use bits 0 to 3 of both words, which keeps neighbours in one word and two words
      assume (drop_idx_i[5:2] == '0 && resolve_idx_i[5:2] == '0);
      assume (lookup_idx_i[5:2] == '0 && watch_idx_i[5:2] == '0);
`endif
    end else begin
      assume (!drop_i && !resolve_i && !lookup_i);
    end
  end

  // Reference bit of the watched burst, with the rules of a map in flops
  logic ref_q;
  always_ff @(posedge clk_i) begin
    if (!rst_n) ref_q <= 1'b0;
    else
      ref_q <= (ref_q && !(clear && resolve_idx_i == watch_idx_i)) ||
          (fail && resolve_idx_i == watch_idx_i) || (drop_i && drop_idx_i == watch_idx_i);
  end

  // Expected answers, Latency cycles after each lookup
  logic [Latency-1:0] exp_valid_q;
  logic [Latency-1:0] exp_watched_q;
  logic [Latency-1:0] exp_bit_q;
  logic [Latency-1:0][SlotWidth-1:0] exp_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      exp_valid_q   <= '0;
      exp_watched_q <= '0;
    end else begin
      exp_valid_q <= {exp_valid_q[Latency-2:0], lookup_i};
      exp_watched_q <= {exp_watched_q[Latency-2:0], lookup_i && lookup_idx_i == watch_idx_i};
      exp_bit_q <= {exp_bit_q[Latency-2:0], ref_q};
      exp_slot_q <= {exp_slot_q[Latency-2:0], lookup_slot_i};
    end
  end

  // Map bit of the watched burst as the RAM and the update queue hold it
  // The RAM holds the bit of every update already written, and the queue, in order, the rest.
  localparam int Depth = 4;
  localparam int PositionWidth = 6;
  localparam logic [1:0] SeqCapture = 2'd1;
  localparam logic [1:0] SeqWrite = 2'd2;

  logic watch_word;
  logic [PositionWidth-1:0] watch_position;
  logic stored_bit;
  logic queued_bit;
  logic [2:0] entry;

  assign watch_word = watch_idx_i[IndexWidth-1];
  assign watch_position = watch_idx_i[PositionWidth-1:0];
  assign stored_bit = u_dut.written_q[watch_word]
                      && u_dut.u_ram.g_flops.mem_q[watch_word][watch_position];

  always_comb begin
    queued_bit = stored_bit;
    for (int i = 0; i < Depth; i++) begin
      entry = u_dut.head_q + 3'(i);
      if (3'(i) < u_dut.count && u_dut.queue_q[entry[1:0]].idx == watch_idx_i) begin
        queued_bit = u_dut.queue_q[entry[1:0]].set;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // Every lookup is answered after the fixed latency, for its own slot
      assert (answer_valid == exp_valid_q[Latency-1]);
      if (exp_valid_q[Latency-1]) assert (answer_slot == exp_slot_q[Latency-1]);

`ifndef QUEUE_ONLY
      // The answer is the bit that a map in flops would give in the lookup cycle
      if (exp_watched_q[Latency-1]) assert (answer_bit == exp_bit_q[Latency-1]);
`ifdef INDUCTION
      // The queue and the RAM together hold the reference bit
      assert (queued_bit == ref_q);

      // The word in the sequencer holds the stored bit of a watched head
      if (u_dut.seq_q == SeqCapture && u_dut.head_word == watch_word
          && u_dut.written_q[watch_word]) begin
        assert (u_dut.ram_rdata[watch_position] == stored_bit);
      end
      if (u_dut.seq_q == SeqWrite && u_dut.head_word == watch_word) begin
        assert (u_dut.word_q[watch_position] == stored_bit);
      end
`endif
`endif

`ifdef REACH_SET
      // Deliberately false, to show that a lookup of a set bit takes place within the depth
      assert (!(exp_watched_q[Latency-1] && exp_bit_q[Latency-1]));
`endif
`ifdef REACH_FULL
      // Deliberately false, to show that BREADY drops within the depth
      assert (room);
`endif
    end
  end

endmodule
