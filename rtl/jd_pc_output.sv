// Compressor output stage

`ifndef SYNTHESIS
`define JD_PC_OUTPUT_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_OUTPUT_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_output
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         en_i,
    input  bin_hdr_t     cmd_i,
    input  comp_bin_t    even_i,
    input  comp_bin_t    odd_i,
    input  bin_flags_t   flags_i,
    output dc_bin_t      pc_o,
    output comp_events_t events_o,
    output logic         eop_o
);

  bin_hdr_t [1:0] cmd_q;
  bin_hdr_t hdr_q;
  comp_bin_t bin_q;
  bin_flags_t flags_q;
  logic zero;
  logic sat;
  logic ovr;
  dc_bin_t pc_q;
  comp_events_t events_q;

  // Wait for the buffer and flag reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q[0] <= '0;
      cmd_q[1] <= '0;
      hdr_q <= '0;
      flags_q <= '0;
    end else if (en_i) begin
      cmd_q[0] <= cmd_i;
      cmd_q[1] <= cmd_q[0];
      hdr_q <= cmd_q[1];
      flags_q <= flags_i;
    end
  end

  // Pick the bin out of its pair
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      bin_q <= cmd_q[1].bin[0] ? odd_i : even_i;
    end
  end

  // Zero the bins that use an unsettled input, then flag them
  assign zero = flags_q.unsettled;
  assign sat  = bin_q.sat && !zero;
  assign ovr  = flags_q.ovr || sat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
      events_q <= '0;
    end else if (en_i) begin
      pc_q.hdr <= hdr_q;
      pc_q.ovr <= hdr_q.valid && ovr;
      pc_q.x <= (zero || !hdr_q.valid) ? '0 : bin_q.x;
      pc_q.y <= (zero || !hdr_q.valid) ? '0 : bin_q.y;
      events_q.ovr_bin <= hdr_q.valid && ovr;
      events_q.sat_bin <= hdr_q.valid && sat;
    end
  end

  assign pc_o = pc_q;
  assign events_o = events_q;
  assign eop_o = pc_q.hdr.valid && pc_q.hdr.eop;

  // Check that a disabled output stage holds still
  `JD_PC_OUTPUT_ASSERT(held_a, !en_i |=> $stable({cmd_q, hdr_q, bin_q, flags_q, pc_q, events_q}))

endmodule
// verilator lint_on SYNCASYNCNET

`undef JD_PC_OUTPUT_ASSERT
