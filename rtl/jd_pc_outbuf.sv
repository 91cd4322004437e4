// Compressor output buffer

`ifndef SYNTHESIS
`define JD_PC_OUTBUF_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_OUTBUF_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_outbuf
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         en_i,
    input  logic      [  CycleWidth-1:0] cycle_i,
    input  logic                         valid_i,
    input  logic                         first_i,
    input  inv_out_t                     x_re_i,
    input  inv_out_t                     x_im_i,
    input  inv_out_t                     y_re_i,
    input  inv_out_t                     y_im_i,
    input  logic                         read_i,
    input  logic      [OutAddrWidth-1:0] read_addr_i,
    output comp_bin_t                    even_o,
    output comp_bin_t                    odd_o
);

  localparam int unsigned Parts = 4;
  localparam int unsigned MetaStages = 2 + ParityStage;
  localparam int unsigned PairBits = 2 * $bits(comp_bin_t);

  typedef struct packed {
    logic valid;
    logic [ElemWidth-1:0] elem;
  } out_meta_t;

  typedef struct packed {
    logic [OutWordBits-PairBits-1:0] spare;
    comp_bin_t odd;
    comp_bin_t even;
  } out_word_t;

  logic in_valid_q;
  logic in_first_q;
  inv_out_t part_q[Parts];
  logic [ElemWidth-1:0] elem_q;
  logic [ElemWidth-1:0] elem;
  iq_t rounded[Parts];
  logic sat[Parts];
  out_meta_t [MetaStages-1:0] meta_q;
  comp_bin_t result;
  comp_bin_t kept;
  out_meta_t kept_meta;
  comp_bin_t even_q;
  logic write;
  logic [OutAddrWidth-1:0] write_addr;
  out_word_t write_word;
  out_word_t read_word;
  // The word's spare bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  out_word_t word_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_q;

  // Register the inverse output and count its elements
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
    end else if (en_i) begin
      in_valid_q <= valid_i;
      in_first_q <= valid_i && first_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      part_q[0] <= x_re_i;
      part_q[1] <= x_im_i;
      part_q[2] <= y_re_i;
      part_q[3] <= y_im_i;
    end
  end

  assign elem = in_first_q ? '0 : elem_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_q <= '0;
    end else if (en_i && in_valid_q) begin
      elem_q <= elem;
    end
  end

  // Round every part to 15 bits
  for (genvar part = 0; part < Parts; part++) begin : g_part
    jd_pc_round u_round (
        .clk_i  (clk_i),
        .en_i   (en_i),
        .value_i(part_q[part]),
        .value_o(rounded[part]),
        .sat_o  (sat[part])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < MetaStages; stage++) begin
        meta_q[stage] <= '0;
      end
    end else if (en_i) begin
      meta_q[0] <= '{valid: in_valid_q, elem: elem};
      for (int stage = 1; stage < MetaStages; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  assign result = '{
          sat: sat[0] || sat[1] || sat[2] || sat[3],
          x: '{i: rounded[0], q: rounded[1]},
          y: '{i: rounded[2], q: rounded[3]}
      };

  // Move the writes onto the parity that the reads leave free
  if (ParityStage != 0) begin : g_parity
    comp_bin_t result_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        result_q <= result;
      end
    end

    assign kept = result_q;
  end else begin : g_direct
    assign kept = result;
  end

  assign kept_meta = meta_q[MetaStages-1];

  // Keep outputs 0 to 511 of each block, two bins to a word
  always_ff @(posedge clk_i) begin
    if (en_i && kept_meta.valid && !kept_meta.elem[0]) begin
      even_q <= kept;
    end
  end

  assign write = en_i && kept_meta.valid && kept_meta.elem[0] && !kept_meta.elem[ElemWidth-1];
  assign write_addr = kept_meta.elem[OutAddrWidth:1];
  assign write_word = '{spare: '0, odd: kept, even: even_q};

  jd_ram_sp #(
      .Words(OutWords),
      .Bits (OutWordBits)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (en_i && (write || read_i)),
      .we_i   (write),
      .addr_i (write ? write_addr : read_addr_i),
      .wdata_i(write_word),
      .rdata_o(read_word)
  );

  // Register the pair that was read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else if (en_i) begin
      read_q <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && read_q) begin
      word_q <= read_word;
    end
  end

  assign even_o = word_q.even;
  assign odd_o  = word_q.odd;

  // Assertions
  `JD_PC_OUTBUF_ASSERT(no_read_on_write_a, !(write && read_i))
  `JD_PC_OUTBUF_ASSERT(no_read_held_a, !en_i |-> !read_i)
  `JD_PC_OUTBUF_ASSERT(held_a, !en_i |=> $stable({in_valid_q, in_first_q, elem_q, meta_q, even_q,
                                                  read_q, word_q}))

`ifndef SYNTHESIS
  // Check that every pair is read exactly as long after its write as the schedule gives, which
  // fails when a pair is read before it is written or is written over before it is read
  localparam int unsigned AgeBase = ReadStart - OutWrite0;
  logic [CycleWidth-1:0] written_at[OutWords];

  always_ff @(posedge clk_i) begin
    if (write) begin
      written_at[write_addr] <= cycle_i;
    end
  end

  `JD_PC_OUTBUF_ASSERT(
      pair_age_a,
      read_i |-> (cycle_i - written_at[read_addr_i]) == CycleWidth'(AgeBase + 2 * read_addr_i))
`endif

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_PC_OUTBUF_ASSERT
