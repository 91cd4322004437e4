// Compressor pulse events

`ifndef SYNTHESIS
`define JD_PC_EVENTS_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_EVENTS_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_events
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         chirp_i,
    input  logic      [  CycleWidth-1:0] cycle_i,
    input  logic                         valid_i,
    input  logic                         sop_i,
    input  ring_idx_t                    ring_idx_i,
    input  ring_t                        ring_i,
    input  logic                         last_read_i,
    input  logic                         last_set_i,
    input  logic                         out_eop_i,
    output bin_hdr_t                     cmd_o,
    output logic                         buf_read_o,
    output logic      [OutAddrWidth-1:0] buf_addr_o,
    output logic                         flag_read_o,
    output logic      [   SlotWidth-1:0] flag_addr_o,
    output logic      [    CompSets-1:0] busy_o,
    output logic                         idle_o
);

  // Pulses that can wait in the queue, at the shortest spacing of two windows
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned PulseCountWidth = 3;
  localparam logic [CycleWidth-1:0] StartAge = CycleWidth'(ReadStart - 1);

  logic in_sop;
  pulse_desc_t head;
  logic empty;
  logic start;

  logic active_q;
  logic issue_q;
  bin_t bin_q;
  len_t last_bin_q;
  ring_idx_t ring_idx_q;
  logic [SlotWidth-1:0] flag_addr_q;
  logic eop;

  logic [PulseCountWidth-1:0] busy_q[CompSets];
  logic [PulseCountWidth-1:0] pulses_q;
  logic [PulseCountWidth-1:0] pulses_d;
  logic idle_q;

  assign in_sop = chirp_i && valid_i && sop_i;

  // Queue every pulse with the cycle of its bin 0
  jd_pc_queue #(
      .Width($bits(pulse_desc_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(in_sop),
      .data_i({
        cycle_i, ring_idx_i, ring_i[ring_idx_i].cfg.win_length, ring_i[ring_idx_i].cfg.comp_bins
      }),
      .pop_i(start),
      .data_o(head),
      .empty_o(empty)
  );

  // Start the pulse's reads so that bin 0 leaves exactly CompLatency after it arrived
  assign start = !empty && ((cycle_i - head.stamp) == StartAge);

  // Issue one bin every other cycle
  assign eop   = ({1'b0, bin_q} == last_bin_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      issue_q <= 1'b0;
      bin_q <= '0;
      last_bin_q <= '0;
      ring_idx_q <= '0;
      flag_addr_q <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        issue_q <= 1'b1;
        bin_q <= '0;
        last_bin_q <= head.win_length - 1'b1;
        ring_idx_q <= head.ring_idx;
        flag_addr_q <= head.stamp[CycleWidth-1:1] + SlotWidth'(head.comp_bins) - 1'b1;
      end else if (active_q) begin
        issue_q <= !issue_q;
        if (issue_q) begin
          bin_q <= bin_q + 1'b1;
          flag_addr_q <= flag_addr_q + 1'b1;
          if (eop) begin
            active_q <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    cmd_o = '0;
    if (active_q && issue_q) begin
      cmd_o.valid = 1'b1;
      cmd_o.sop = (bin_q == '0);
      cmd_o.eop = eop;
      cmd_o.ring_idx = ring_idx_q;
      cmd_o.bin = bin_q;
    end
  end

  assign buf_read_o  = active_q && issue_q && !bin_q[0];
  assign buf_addr_o  = bin_q[OutAddrWidth:1];
  assign flag_read_o = active_q && issue_q;
  assign flag_addr_o = flag_addr_q;

  // Count the pulses on each set from bin 0 to the last H read
  for (genvar set = 0; set < CompSets; set++) begin : g_busy
    logic take;
    logic drop;

    assign take = in_sop && (ring_i[ring_idx_i].cfg.comp_set == 1'(set));
    assign drop = last_read_i && (last_set_i == 1'(set));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[set] <= '0;
      end else begin
        busy_q[set] <= busy_q[set] + PulseCountWidth'(take) - PulseCountWidth'(drop);
      end
    end

    // Show a pulse from the cycle of its bin 0 on
    assign busy_o[set] = take || (busy_q[set] != '0);

    `JD_PC_EVENTS_ASSERT(busy_no_underflow_a, drop |-> take || busy_q[set] != '0)
    `JD_PC_EVENTS_ASSERT(busy_no_overflow_a, take |-> drop || busy_q[set] != '1)
  end

  // Count the pulses from bin 0 in to the last bin out
  assign pulses_d = pulses_q + PulseCountWidth'(in_sop) - PulseCountWidth'(out_eop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulses_q <= '0;
      idle_q   <= 1'b1;
    end else begin
      pulses_q <= pulses_d;
      idle_q   <= (pulses_d == '0);
    end
  end

  assign idle_o = idle_q;

  // Assertions
  `JD_PC_EVENTS_ASSERT(one_pulse_out_a, start |-> !active_q)
  `JD_PC_EVENTS_ASSERT(start_never_missed_a, !empty |-> (cycle_i - head.stamp) <= StartAge)
  `JD_PC_EVENTS_ASSERT(pulses_no_underflow_a, out_eop_i |-> in_sop || pulses_q != '0)
  `JD_PC_EVENTS_ASSERT(pulses_no_overflow_a, in_sop |-> out_eop_i || pulses_q != '1)

  // Check that the event queue holds still outside chirp mode
  `JD_PC_EVENTS_ASSERT(held_a, !chirp_i |=> $stable({active_q, issue_q, bin_q, last_bin_q,
                                                     ring_idx_q, flag_addr_q, pulses_q, idle_q,
                                                     empty, busy_o}))

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_PC_EVENTS_ASSERT
