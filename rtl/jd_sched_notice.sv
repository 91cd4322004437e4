// Step notice hold

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_sched_notice (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  jd_pkg::step_t          step_notice_i,
    input  jd_pkg::addend_t        addend_i,
    input  logic                   live_i,
    input  logic                   load_ready_i,
    input  logic                   load_i,
    input  logic                   disarm_i,
    input  logic                   reject_i,
    output logic                   take_o,
    output logic                   held_o,
    output logic                   held_sec_ok_o,
    output logic signed     [32:0] held_ns_o,
    output logic            [32:0] held_frac_o,
    output logic signed     [32:0] held_check_o,
    output logic                   reject_o
);

`ifndef SYNTHESIS
  `define JD_NOTICE_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_NOTICE_ASSERT(name, prop)
`endif

  import jd_pkg::*;

  localparam int unsigned AgeWidth = 6;
  localparam logic [AgeWidth-1:0] AgeMax = '1;
  localparam logic [AgeWidth-1:0] HeldAgeMax = AgeWidth'(LaunchLeadCycles - 1);
  localparam logic [AgeWidth-1:0] RejectAge = AgeWidth'(LaunchLeadCycles + 2);
  localparam int unsigned LagNsWidth = 10;
  localparam logic signed [32:0] Billion = 33'sd1_000_000_000;

  step_t held_q;
  logic [AgeWidth-1:0] age_q;
  logic signed [32:0] held_ns_q;
  logic [LagNsWidth-1:0] lag_ns_q;
  logic lag_carry_q;
  logic [31:0] lag_frac_q;
  logic reject_pending_q;
  logic fresh;
  logic inject;

  // Fold the seconds of a step into its nanoseconds
  function automatic logic signed [32:0] folded_ns(logic signed [SecWidth-1:0] sec,
                                                   logic signed [NsWidth:0] ns);
    return 33'(ns) + ((sec == 48'sd1) ? Billion : (sec == -48'sd1) ? -Billion : 33'sd0);
  endfunction

  // Keep the latest notice, its age and the addends counted since it
  // A notice that comes before the countdown is loaded still has to reach it. The check against
  // the countdown then uses the loaded value plus the addends that the held notice is late by.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      age_q <= AgeMax;
      held_ns_q <= '0;
      lag_ns_q <= '0;
      lag_carry_q <= 1'b0;
      lag_frac_q <= '0;
    end else if (step_notice_i.valid) begin
      held_q <= step_notice_i;
      age_q <= AgeWidth'(1);
      held_ns_q <= folded_ns(step_notice_i.sec, step_notice_i.ns);
      lag_ns_q <= LagNsWidth'(addend_i.ns);
      lag_carry_q <= 1'b0;
      lag_frac_q <= addend_i.frac;
    end else if (age_q != AgeMax) begin
      age_q <= age_q + 1'b1;
      if (age_q <= HeldAgeMax) begin
        {lag_carry_q, lag_frac_q} <= {1'b0, lag_frac_q} + {1'b0, addend_i.frac};
        lag_ns_q <= lag_ns_q + LagNsWidth'(addend_i.ns) + LagNsWidth'(lag_carry_q);
      end
    end
  end

  // Pass a fresh notice while the countdown runs, or the held one when it is loaded
  // A fresh notice never meets a held one that is young enough to be passed on.
  assign held_o = load_ready_i && held_q.valid && age_q <= HeldAgeMax;
  assign fresh = step_notice_i.valid && (live_i || load_i) && !disarm_i;
  assign inject = held_o && load_i;
  assign take_o = fresh || inject;

  // Form the held notice's first-stage operands from registers
  // The scheduler selects them at its register inputs, behind its own adds for a fresh notice, so
  // that the arm sequence state behind held_o never sits in front of a 33-bit carry chain.
  assign held_sec_ok_o = (held_q.sec == '0) || (held_q.sec == 48'sd1) || (held_q.sec == -48'sd1);
  assign held_ns_o = held_ns_q;
  assign held_frac_o = {1'b0, held_q.frac} + {1'b0, addend_i.frac};
  assign held_check_o = held_ns_q + $signed(~{23'd0, lag_ns_q}) + $signed({32'd0, !lag_carry_q});

  // Report a refused step when the gate path would have refused it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_pending_q <= 1'b0;
    end else if (disarm_i || reject_o) begin
      reject_pending_q <= 1'b0;
    end else if (reject_i) begin
      reject_pending_q <= 1'b1;
    end
  end

  assign reject_o = reject_pending_q && age_q == RejectAge;

  // Invariants
  `JD_NOTICE_ASSERT(a_notices_apart, step_notice_i.valid |-> age_q > RejectAge)
  `JD_NOTICE_ASSERT(a_held_alone, held_o |-> !step_notice_i.valid)
  `JD_NOTICE_ASSERT(a_reject_in_time, reject_i |-> age_q < RejectAge)
  `JD_NOTICE_ASSERT(a_reject_once, reject_i |-> !reject_pending_q)
  `JD_NOTICE_ASSERT(a_held_folded, held_ns_q == folded_ns(held_q.sec, held_q.ns))

  `undef JD_NOTICE_ASSERT

endmodule
