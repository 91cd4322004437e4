// Miter of the compressor's event queue against a mutated copy

module jd_pc_events_miter
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic chirp_i,
    input logic [CycleWidth-1:0] cycle_i,
    input logic valid_i,
    input logic sop_i,
    input ring_idx_t ring_idx_i,
    input ring_t ring_i,
    input logic last_read_i,
    input logic last_set_i,
    input logic out_eop_i
);
  bin_hdr_t cmd_a, cmd_b;
  logic buf_read_a, buf_read_b, flag_read_a, flag_read_b, idle_a, idle_b;
  logic [OutAddrWidth-1:0] buf_addr_a, buf_addr_b;
  logic [SlotWidth-1:0] flag_addr_a, flag_addr_b;
  logic [CompSets-1:0] busy_a, busy_b;

  jd_pc_events u_gold (.clk_i, .rst_ni, .chirp_i, .cycle_i, .valid_i, .sop_i, .ring_idx_i, .ring_i, .last_read_i,
      .last_set_i, .out_eop_i, .cmd_o(cmd_a), .buf_read_o(buf_read_a), .buf_addr_o(buf_addr_a),
      .flag_read_o(flag_read_a), .flag_addr_o(flag_addr_a), .busy_o(busy_a), .idle_o(idle_a));
  jd_pc_events_mut u_gate (.clk_i, .rst_ni, .chirp_i, .cycle_i, .valid_i, .sop_i, .ring_idx_i, .ring_i, .last_read_i,
      .last_set_i, .out_eop_i, .cmd_o(cmd_b), .buf_read_o(buf_read_b), .buf_addr_o(buf_addr_b),
      .flag_read_o(flag_read_b), .flag_addr_o(flag_addr_b), .busy_o(busy_b), .idle_o(idle_b));

  // Start both copies in reset
  logic first = 1'b1;
  always_ff @(posedge clk_i) first <= 1'b0;

  // Every register of the two copies is equal, except the issue phase while a copy is inactive,
  // where neither reads it. This is the induction invariant; the last assertion is the claim.
  logic same_state;
  always_comb begin
    same_state = u_gold.active_q == u_gate.active_q
        && (!u_gold.active_q || u_gold.issue_q == u_gate.issue_q)
        && u_gold.bin_q == u_gate.bin_q && u_gold.last_bin_q == u_gate.last_bin_q
        && u_gold.ring_idx_q == u_gate.ring_idx_q && u_gold.flag_addr_q == u_gate.flag_addr_q
        && u_gold.pulses_q == u_gate.pulses_q && u_gold.idle_q == u_gate.idle_q
        && u_gold.u_queue.head_q == u_gate.u_queue.head_q && u_gold.u_queue.tail_q == u_gate.u_queue.tail_q
        && u_gold.u_queue.count_q == u_gate.u_queue.count_q;
    for (int set = 0; set < CompSets; set++) begin
      same_state = same_state && u_gold.busy_q[set] == u_gate.busy_q[set];
    end
    for (int slot = 0; slot < u_gold.QueueDepth; slot++) begin
      same_state = same_state && u_gold.u_queue.entry_q[slot] == u_gate.u_queue.entry_q[slot];
    end
  end

  always_comb begin
    if (first) assume (!rst_ni);
    if (!first) assert (same_state);
    if (!first) assert (cmd_a == cmd_b && buf_read_a == buf_read_b && buf_addr_a == buf_addr_b
        && flag_read_a == flag_read_b && flag_addr_a == flag_addr_b && busy_a == busy_b && idle_a == idle_b);
  end
endmodule
