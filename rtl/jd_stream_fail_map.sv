// Failed-write map

module jd_stream_fail_map #(
    parameter int unsigned Bursts = 4096,
    parameter int unsigned SlotWidth = 5,
    parameter int unsigned RamWords = 256,
    localparam int unsigned IndexWidth = $clog2(Bursts)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  drop_i,
    input  logic [IndexWidth-1:0] drop_idx_i,
    input  logic                  fail_i,
    input  logic [IndexWidth-1:0] fail_idx_i,
    input  logic                  clear_i,
    input  logic [IndexWidth-1:0] clear_idx_i,
    output logic                  room_o,
    output logic                  idle_o,
    input  logic                  lookup_i,
    input  logic [IndexWidth-1:0] lookup_idx_i,
    input  logic [ SlotWidth-1:0] lookup_slot_i,
    output logic                  answer_valid_o,
    output logic [ SlotWidth-1:0] answer_slot_o,
    output logic                  answer_bit_o
);

  localparam int unsigned WordBits = 64;
  localparam int unsigned PositionWidth = $clog2(WordBits);
  localparam int unsigned Words = Bursts / WordBits;
  localparam int unsigned WordWidth = IndexWidth - PositionWidth;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);
  localparam int unsigned Depth = 4;
  localparam int unsigned PtrWidth = $clog2(Depth) + 1;

  typedef logic [WordWidth-1:0] word_idx_t;
  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  typedef struct packed {
    logic set;
    logic [IndexWidth-1:0] idx;
  } update_t;

  typedef struct packed {
    logic valid;
    logic [IndexWidth-1:0] idx;
    logic [SlotWidth-1:0] slot;
  } lookup_t;

  typedef struct packed {
    logic valid;
    logic written;
    position_t position;
    logic [SlotWidth-1:0] slot;
  } probe_t;

  typedef enum logic [1:0] {
    SeqIdle,
    SeqCapture,
    SeqWrite
  } seq_e;

  // Update queue
  update_t queue_q[Depth];
  ptr_t head_q;
  ptr_t tail_q;
  ptr_t count;
  logic [PtrWidth-2:0] second_entry;
  update_t first_update;
  update_t second_update;
  logic push_first;
  logic push_second;
  logic pop;
  update_t head;

  // Take the resolution ahead of the drop, so that a set wins over a clear in the same cycle
  assign push_first = fail_i || clear_i || drop_i;
  assign push_second = (fail_i || clear_i) && drop_i;
  assign first_update = (fail_i || clear_i) ?
      '{set: fail_i, idx: fail_i ? fail_idx_i : clear_idx_i} :
      '{set: 1'b1, idx: drop_idx_i};
  assign second_update = '{set: 1'b1, idx: drop_idx_i};
  assign second_entry = tail_q[PtrWidth-2:0] + 1'b1;
  assign count = tail_q - head_q;
  assign head = queue_q[head_q[PtrWidth-2:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      tail_q <= tail_q + ptr_t'(push_first) + ptr_t'(push_second);
      if (pop) begin
        head_q <= head_q + ptr_t'(1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_first) begin
      queue_q[tail_q[PtrWidth-2:0]] <= first_update;
    end
    if (push_second) begin
      queue_q[second_entry] <= second_update;
    end
  end

  // Grant B and discards only with room for two entries
  ptr_t count_next;

  assign count_next = count + ptr_t'(push_first) + ptr_t'(push_second) - ptr_t'(pop);
  assign room_o = count_next <= ptr_t'(Depth - 2);

  // Lookup stages
  lookup_t lookup_q;
  probe_t probe_q;
  logic answer_valid_q;
  logic [SlotWidth-1:0] answer_slot_q;
  logic answer_bit_q;

  // Words never written since reset read as zero
  logic [Words-1:0] written_q;
  logic [WordBits-1:0] ram_rdata;
  word_idx_t lookup_word;

  assign lookup_word = lookup_q.idx[IndexWidth-1:PositionWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
      probe_q <= '0;
      answer_valid_q <= 1'b0;
      answer_slot_q <= '0;
      answer_bit_q <= 1'b0;
    end else begin
      lookup_q <= '{valid: lookup_i, idx: lookup_idx_i, slot: lookup_slot_i};
      probe_q <= '{
          valid: lookup_q.valid,
          written: written_q[lookup_word],
          position: lookup_q.idx[PositionWidth-1:0],
          slot: lookup_q.slot
      };
      answer_valid_q <= probe_q.valid;
      answer_slot_q <= probe_q.slot;
      answer_bit_q <= probe_q.written && ram_rdata[probe_q.position];
    end
  end

  // Read-modify-write sequencer
  seq_e seq_q;
  logic [WordBits-1:0] word_q;
  logic start;
  word_idx_t head_word;
  logic [WordBits-1:0] head_mask;
  logic [WordBits-1:0] new_word;

  // Start only when no lookup holds the port, so a lookup is never delayed
  assign start = (seq_q == SeqIdle) && (count != '0) && !lookup_q.valid;
  assign pop = seq_q == SeqWrite;
  assign head_word = head.idx[IndexWidth-1:PositionWidth];
  assign head_mask = WordBits'(1) << head.idx[PositionWidth-1:0];
  assign new_word = head.set ? (word_q | head_mask) : (word_q & ~head_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqIdle;
      written_q <= '0;
    end else begin
      case (seq_q)
        SeqIdle: begin
          if (start) begin
            seq_q <= SeqCapture;
          end
        end
        SeqCapture: begin
          seq_q <= SeqWrite;
        end
        SeqWrite: begin
          seq_q <= SeqIdle;
          written_q[head_word] <= 1'b1;
        end
        default: begin
          seq_q <= SeqIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_q == SeqCapture) begin
      word_q <= written_q[head_word] ? ram_rdata : '0;
    end
  end

  // One port, shared by lookups, sequencer reads and sequencer writes
  logic ram_ce;
  logic ram_we;
  logic [RamAddrWidth-1:0] ram_addr;

  always_comb begin
    ram_ce   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = '0;
    if (seq_q == SeqWrite) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = RamAddrWidth'(head_word);
    end else if (lookup_q.valid) begin
      ram_ce   = 1'b1;
      ram_addr = RamAddrWidth'(lookup_word);
    end else if (start) begin
      ram_ce   = 1'b1;
      ram_addr = RamAddrWidth'(head_word);
    end
  end

  jd_ram_sp #(
      .Words(RamWords),
      .Bits (WordBits)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(new_word),
      .rdata_o(ram_rdata)
  );

  assign idle_o = (seq_q == SeqIdle) && (count == '0);
  assign answer_valid_o = answer_valid_q;
  assign answer_slot_o = answer_slot_q;
  assign answer_bit_o = answer_bit_q;

  // Assertions
`ifndef SYNTHESIS
  `define JD_FM_ASSERT(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s", `"name`");

  logic room_q;
  logic [2:0] aux_wait_q;
  logic [1:0] aux_drop_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
      aux_wait_q <= '0;
      aux_drop_gap_q <= 2'd3;
    end else begin
      room_q <= room_o;
      if (drop_i) begin
        aux_drop_gap_q <= '0;
      end else if (aux_drop_gap_q != 2'd3) begin
        aux_drop_gap_q <= aux_drop_gap_q + 2'd1;
      end
      if (pop || (count == '0)) begin
        aux_wait_q <= '0;
      end else begin
        aux_wait_q <= aux_wait_q + 1'b1;
      end
    end
  end

  // Queue never overflows, and resolutions come only with room granted
  `JD_FM_ASSERT(a_map_queue_bound, count <= ptr_t'(Depth))
  `JD_FM_ASSERT(a_resolve_room, !(fail_i || clear_i) || room_q)
  `JD_FM_ASSERT(a_resolve_one, !(fail_i && clear_i))

  // Drops at least four cycles apart, which the write side keeps with a wide margin
  `JD_FM_ASSERT(a_drop_spacing, !drop_i || (aux_drop_gap_q == 2'd3))

  // The sequencer works only on a queued update
  `JD_FM_ASSERT(a_seq_entry, (seq_q == SeqIdle) || (count != '0))

  // The head is applied at most three cycles after it arrives or after the last one
  `JD_FM_ASSERT(a_map_progress, aux_wait_q <= 3'd3)

  // A lookup sees every earlier update, and meets no sequencer write
  `JD_FM_ASSERT(a_lookup_idle, !lookup_i || idle_o)
  `JD_FM_ASSERT(a_port_once, !((seq_q == SeqWrite) && lookup_q.valid))

  // Every answer is the bit of a map in flops as it stood in the lookup cycle. The formal
  // harness checks one watched bit instead, because a whole reference map has no short invariant.
`ifndef FORMAL
  logic [Bursts-1:0] aux_map_q;
  logic [2:0] aux_lookup_q;
  logic [2:0] aux_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_map_q <= '0;
      aux_lookup_q <= '0;
      aux_bit_q <= '0;
    end else begin
      aux_lookup_q <= {aux_lookup_q[1:0], lookup_i};
      aux_bit_q <= {aux_bit_q[1:0], aux_map_q[lookup_idx_i]};
      if (clear_i) begin
        aux_map_q[clear_idx_i] <= 1'b0;
      end
      if (fail_i) begin
        aux_map_q[fail_idx_i] <= 1'b1;
      end
      if (drop_i) begin
        aux_map_q[drop_idx_i] <= 1'b1;
      end
    end
  end

  `JD_FM_ASSERT(a_answer_time, answer_valid_q == aux_lookup_q[2])
  `JD_FM_ASSERT(a_answer_bit, !answer_valid_q || (answer_bit_q == aux_bit_q[2]))
`endif

  `undef JD_FM_ASSERT
`endif

endmodule
