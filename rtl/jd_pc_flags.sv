// Compressor bin flags

`ifndef SYNTHESIS
`define JD_PC_FLAGS_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_FLAGS_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_flags
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       chirp_i,
    input  logic       [SlotWidth-1:0] slot_i,
    input  logic                       valid_i,
    input  logic                       sop_i,
    input  logic                       eop_i,
    input  ring_idx_t                  ring_idx_i,
    input  logic                       ovr_i,
    input  logic                       dc_unsettled_i,
    input  ring_t                      ring_i,
    input  logic                       read_i,
    input  logic       [SlotWidth-1:0] read_addr_i,
    output bin_flags_t                 flags_o
);

  // Keep the flags of 32 slots in each word of a 256x64 macro, of which the ring uses 64 words
  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroBits = 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
  localparam int unsigned SlotsPerWord = MacroBits / $bits(bin_flags_t);
  localparam int unsigned PosWidth = $clog2(SlotsPerWord);
  localparam int unsigned WordWidth = SlotWidth - PosWidth;

  typedef logic [CompBinsWidth-1:0] run_t;

  logic in_valid;
  logic in_sop;
  run_t bins_q;
  run_t span;
  run_t ovr_run_q;
  run_t unsettled_run_q;
  bin_flags_t window;

  logic [PosWidth-1:0] in_pos;
  bin_flags_t [SlotsPerWord-1:0] stage_q;
  logic write_q;
  logic [WordWidth-1:0] write_word_q;
  bin_flags_t [SlotsPerWord-1:0] read_word;
  logic read_q;
  logic [PosWidth-1:0] read_pos_q;
  bin_flags_t flags_q;

  assign in_valid = chirp_i && valid_i;
  assign in_sop = in_valid && sop_i;

  // Count down the C - 1 bins after the latest flagged bin, so that bin n carries the OR of its
  // own flag and those of the C - 1 bins before it. That OR belongs to output bin n - C + 1.
  assign span = (in_sop ? ring_i[ring_idx_i].cfg.comp_bins : bins_q) - 1'b1;

  assign window.ovr = ovr_i || (!in_sop && ovr_run_q != '0);
  assign window.unsettled = dc_unsettled_i || (!in_sop && unsettled_run_q != '0);

  function automatic run_t next_run(input logic hit, input logic sop, input run_t run,
                                    input run_t span_now);
    if (hit) begin
      return span_now;
    end else if (sop || run == '0) begin
      return '0;
    end
    return run - 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bins_q <= '0;
      ovr_run_q <= '0;
      unsettled_run_q <= '0;
    end else if (in_valid) begin
      if (in_sop) begin
        bins_q <= ring_i[ring_idx_i].cfg.comp_bins;
      end
      ovr_run_q <= next_run(ovr_i, in_sop, ovr_run_q, span);
      unsettled_run_q <= next_run(dc_unsettled_i, in_sop, unsettled_run_q, span);
    end
  end

  // Collect the flags by arrival slot, and write the word in the cycle after its last slot or the
  // pulse's last bin. Two pulses never share a word, so a slot that no bin filled is never read.
  assign in_pos = slot_i[PosWidth-1:0];

  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      stage_q[in_pos] <= window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_word_q <= '0;
    end else begin
      write_q <= in_valid && (in_pos == PosWidth'(SlotsPerWord - 1) || eop_i);
      write_word_q <= slot_i[SlotWidth-1:PosWidth];
    end
  end

  jd_ram_sp #(
      .Words(MacroWords),
      .Bits (MacroBits)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (write_q || read_i),
      .we_i   (write_q),
      .addr_i (MacroAddrWidth'(write_q ? write_word_q : read_addr_i[SlotWidth-1:PosWidth])),
      .wdata_i(stage_q),
      .rdata_o(read_word)
  );

  // Register the flags of the slot that was read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_pos_q <= '0;
      flags_q <= '0;
    end else begin
      read_q <= read_i;
      read_pos_q <= read_addr_i[PosWidth-1:0];
      if (read_q) begin
        flags_q <= read_word[read_pos_q];
      end
    end
  end

  assign flags_o = flags_q;

  // Assertions
  `JD_PC_FLAGS_ASSERT(no_read_on_write_a, !(write_q && read_i))

  // Check that the flags hold still outside chirp mode
  `JD_PC_FLAGS_ASSERT(held_a, !chirp_i |=> $stable({bins_q, ovr_run_q, unsettled_run_q, stage_q,
                                                    write_q, read_q, read_pos_q, flags_q}))
  `JD_PC_FLAGS_ASSERT(no_access_held_a, !chirp_i |-> !(write_q || read_i))

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_PC_FLAGS_ASSERT
