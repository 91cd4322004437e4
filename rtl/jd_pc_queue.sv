// Small flop queue

`ifndef SYNTHESIS
`define JD_PC_QUEUE_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_QUEUE_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_queue #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    input  logic             pop_i,
    output logic [Width-1:0] data_o,
    output logic             empty_o
);

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : g_depth_check
    $error("jd_pc_queue: Depth %0d must be a power of 2 of at least 2", Depth);
  end

  logic [Width-1:0] entry_q[Depth];
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [PtrWidth:0] count_q;

  // Write at the tail, read at the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Depth; slot++) begin
        entry_q[slot] <= '0;
      end
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        entry_q[tail_q] <= data_i;
        tail_q <= tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (PtrWidth + 1)'(push_i) - (PtrWidth + 1)'(pop_i);
    end
  end

  assign data_o  = entry_q[head_q];
  assign empty_o = (count_q == '0);

  // Assertions
  `JD_PC_QUEUE_ASSERT(no_overflow_a, push_i |-> (count_q < (PtrWidth + 1)'(Depth)) || pop_i)
  `JD_PC_QUEUE_ASSERT(no_underflow_a, pop_i |-> !empty_o)

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_PC_QUEUE_ASSERT
