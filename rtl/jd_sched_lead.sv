// Launch lead hold

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_sched_lead (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        decide_i,
    input  logic              [jd_pkg::SerBinWidth-1:0] bin_i,
    input  jd_pkg::ring_idx_t                           ring_idx_i,
    input  logic              [                   47:0] index_i,
    input  logic              [                    7:0] whole_i,
    input  logic              [                   31:0] frac_i,
    input  logic                                        skip_i,
    input  logic                                        disarm_i,
    output jd_pkg::launch_t                             gen_launch_o,
    output logic                                        gen_cancel_o,
    output logic                                        release_o,
    output logic              [jd_pkg::SerBinWidth-1:0] release_bin_o,
    output logic              [                   47:0] release_index_o,
    output logic              [                    7:0] release_whole_o,
    output logic              [                   31:0] release_frac_o,
    output logic                                        skip_o
);

`ifndef SYNTHESIS
  `define JD_LEAD_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_LEAD_ASSERT(name, prop)
`endif

  import jd_pkg::*;

  localparam int unsigned WaitWidth = 6;
  localparam logic [WaitWidth-1:0] LastWait = WaitWidth'(LaunchLeadCycles - 1);

  logic stage_valid_q;
  logic [SerBinWidth-1:0] stage_bin_q;
  ring_idx_t stage_ring_q;
  logic pending_q;
  logic announced_q;
  logic [WaitWidth-1:0] wait_q;
  logic [SerBinWidth-1:0] bin_q;
  logic [47:0] index_q;
  logic [7:0] whole_q;
  logic [31:0] frac_q;
  logic [LaunchLeadCycles-1:0] skip_line_q;
  logic due;

  assign due = pending_q && wait_q == '0;

  // Announce the launch to the generator two cycles after the decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_bin_q   <= '0;
      stage_ring_q  <= '0;
      gen_launch_o  <= '0;
    end else begin
      stage_valid_q <= decide_i;
      if (decide_i) begin
        stage_bin_q  <= bin_i;
        stage_ring_q <= ring_idx_i;
      end
      gen_launch_o.valid <= stage_valid_q && !disarm_i;
      gen_launch_o.ser_bin <= stage_bin_q;
      gen_launch_o.ring_idx <= stage_ring_q;
    end
  end

  // Hold the decided launch until the cycle in which the gate path decides it
  // A disarm drops a held launch that is not due before it, and takes it back from the generator
  // once the generator has seen it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      announced_q <= 1'b0;
      wait_q <= '0;
      bin_q <= '0;
      index_q <= '0;
      whole_q <= '0;
      frac_q <= '0;
      gen_cancel_o <= 1'b0;
    end else begin
      gen_cancel_o <= disarm_i && pending_q && (announced_q || gen_launch_o.valid);
      if (decide_i) begin
        pending_q <= 1'b1;
        announced_q <= 1'b0;
        wait_q <= LastWait;
        bin_q <= bin_i;
        index_q <= index_i;
        whole_q <= whole_i;
        frac_q <= frac_i;
      end else if (disarm_i || due) begin
        pending_q   <= 1'b0;
        announced_q <= 1'b0;
      end else if (pending_q) begin
        wait_q <= wait_q - 1'b1;
        if (gen_launch_o.valid) begin
          announced_q <= 1'b1;
        end
      end
    end
  end

  // Delay the skipped grid points by the same lead
  // A disarm keeps the skip of its own cycle, which the gate path still counts, and drops the rest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_line_q <= '0;
    end else if (disarm_i) begin
      skip_line_q <= '0;
    end else begin
      skip_line_q <= {skip_i, skip_line_q[LaunchLeadCycles-1:1]};
    end
  end

  assign release_o = due && !disarm_i;
  assign release_bin_o = bin_q;
  assign release_index_o = index_q;
  assign release_whole_o = whole_q;
  assign release_frac_o = frac_q;
  assign skip_o = skip_line_q[0];

  // Invariants
  `JD_LEAD_ASSERT(a_one_pending, decide_i |-> !pending_q)
  `JD_LEAD_ASSERT(a_no_skip_pending, skip_i |-> !decide_i)
  `JD_LEAD_ASSERT(a_announced, due |-> announced_q)
  `JD_LEAD_ASSERT(a_cancel_disarm, gen_cancel_o |-> $past(disarm_i))

  `undef JD_LEAD_ASSERT

endmodule
