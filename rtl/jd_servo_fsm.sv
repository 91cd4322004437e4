// Servo loop states

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_servo_fsm (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              active_i,
    input  jd_pkg::servo_err_t                                err_i,
    input  logic                                              end_i,
    input  logic                  [                      7:0] lock_count_i,
    input  logic                  [                      7:0] loss_count_i,
    output logic                                              locked_o,
    output logic                                              holdover_o,
    output logic                                              ref_lost_o,
    output logic signed           [                     31:0] phase_err_o,
    output jd_pkg::step_t                                     step_o,
    output jd_pkg::servo_events_t                             events_o,
    output jd_pkg::servo_op_e                                 op_o,
    output logic signed           [jd_pkg::ServoErrWidth-1:0] first_o,
    output logic signed           [                     31:0] e32_o
);

`ifndef SYNTHESIS
  `define JD_FSM_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_FSM_ASSERT(name, prop)
`endif

  import jd_pkg::*;
  import jd_tb_pkg::*;

  // Wait three step latencies, so that a step held behind a software step has also taken effect.
  // An interval end reaches this module three cycles after it occurs.
  localparam int unsigned StepSettle = 3 * StepLatency + 3;
  localparam int unsigned AgeWidth = 8;

  servo_fsm_t cur;
  servo_fsm_t next;
  logic [AgeWidth-1:0] step_age_q;
  step_t step_d;

  logic [8:0] lock_need;
  logic [8:0] loss_need;
  logic [8:0] lock_next;
  logic [8:0] miss_next;
  logic in_loop;
  logic acq_counting;

  assign lock_need = (lock_count_i == '0) ? 9'd1 : {1'b0, lock_count_i};
  assign loss_need = (loss_count_i == '0) ? 9'd1 : {1'b0, loss_count_i};
  assign miss_next = {1'b0, cur.miss_run} + 9'd1;

  // States that count missing intervals, whatever HOLDOVER is. An interval that ends in
  // ACQ_FIRST has had its first edge.
  assign in_loop = cur.state == SERVO_TRACK || cur.state == SERVO_LOCKED;
  assign acq_counting = cur.state == SERVO_ACQ_WAIT || cur.state == SERVO_ACQ_SECOND;

  // Count a missing interval and enter holdover at the loss count
  function automatic servo_fsm_t miss_interval(servo_fsm_t fsm, logic [8:0] run_next,
                                               logic [8:0] need);
    fsm.events.missing = 1'b1;
    fsm.miss_run = (fsm.miss_run == '1) ? fsm.miss_run : run_next[7:0];
    if (run_next >= need) begin
      fsm.events.lock_lost = (fsm.state == SERVO_LOCKED);
      fsm.state = SERVO_HOLDOVER;
      fsm.holdover = 1'b1;
      fsm.op = WORD_HOLD;
      fsm.events.ref_loss = 1'b1;
    end
    return fsm;
  endfunction

  // Take the first edge of an interval, and reacquire when it is out of range. A loop update
  // follows when the result still has seen set and the state unchanged.
  function automatic servo_fsm_t take_edge(servo_fsm_t fsm, logic signed [ServoErrWidth-1:0] e16,
                                           logic signed [31:0] e32, logic out_of_range);
    if (fsm.seen) begin
      fsm.events.doubled = 1'b1;
    end else begin
      fsm.seen = 1'b1;
      fsm.miss_run = '0;
      fsm.phase_err = e32;
      if (out_of_range) begin
        fsm.events.lock_lost = (fsm.state == SERVO_LOCKED);
        fsm.state = SERVO_ACQ_FIRST;
        fsm.first = e16;
      end else begin
        fsm.op = WORD_LOOP;
      end
    end
    return fsm;
  endfunction

  always_comb begin
    next = cur;
    next.events = '0;
    next.op = WORD_NONE;
    step_d = '0;
    lock_next = '0;

    if (!active_i) begin
      next.state = SERVO_OFF;
      next.holdover = 1'b0;
      next.events.lock_lost = (cur.state == SERVO_LOCKED);
    end else if (cur.state == SERVO_OFF) begin
      next.state = SERVO_ACQ_WAIT;
      next.seen = 1'b0;
      next.miss_run = '0;
      next.op = WORD_SEED;
    end else begin

      // Close the interval first
      if (end_i) begin
        case (cur.state)
          SERVO_ACQ_WAIT, SERVO_ACQ_SECOND: begin
            next.state = SERVO_ACQ_WAIT;
            next = miss_interval(next, miss_next, loss_need);
          end
          SERVO_ACQ_FIRST: next.state = SERVO_ACQ_SECOND;
          SERVO_STEP: begin
            if (step_age_q >= AgeWidth'(StepSettle)) begin
              next.state = SERVO_TRACK;
              next.lock_run = '0;
              next.miss_run = '0;
            end
          end
          SERVO_TRACK, SERVO_LOCKED: begin
            if (!cur.seen) begin
              if (cur.state == SERVO_TRACK) begin
                next.lock_run = '0;
              end
              next = miss_interval(next, miss_next, loss_need);
            end
          end
          default: ;
        endcase
        next.seen = 1'b0;
      end

      // Then take the timestamp in the new interval
      if (err_i.valid) begin
        case (next.state)
          SERVO_ACQ_WAIT, SERVO_ACQ_FIRST: begin
            next.state = SERVO_ACQ_FIRST;
            next.miss_run = '0;
            next.first = err_i.e16;
            next.phase_err = err_i.e32;
          end
          SERVO_ACQ_SECOND: begin
            next.state = SERVO_STEP;
            next.holdover = 1'b0;
            next.miss_run = '0;
            next.op = WORD_FREQ;
            next.phase_err = err_i.e32;
            step_d.valid = 1'b1;
            step_d.ns = err_i.step_ns;
            step_d.frac = err_i.step_frac;
          end
          SERVO_TRACK: begin
            next = take_edge(next, err_i.e16, err_i.e32, err_i.out_of_range);
            if (next.op == WORD_LOOP) begin
              lock_next = {1'b0, next.lock_run} + 9'd1;
              if (!err_i.under) begin
                next.lock_run = '0;
              end else if (lock_next >= lock_need) begin
                next.state = SERVO_LOCKED;
                next.lock_run = '0;
                next.events.lock_gained = 1'b1;
              end else begin
                next.lock_run = lock_next[7:0];
              end
            end
          end
          SERVO_LOCKED: begin
            if (!err_i.in_window) begin
              next.events.outside = 1'b1;
            end else begin
              next = take_edge(next, err_i.e16, err_i.e32, err_i.out_of_range);
              if (next.op == WORD_LOOP && !err_i.under) begin
                next.state = SERVO_TRACK;
                next.lock_run = '0;
                next.events.lock_lost = 1'b1;
              end
            end
          end
          SERVO_HOLDOVER: begin
            next.state = SERVO_ACQ_FIRST;
            next.miss_run = '0;
            next.first = err_i.e16;
            next.phase_err = err_i.e32;
            next.events.ref_return = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // Register the state, flags and strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur <= '{state: SERVO_OFF, op: WORD_NONE, default: '0};
      step_age_q <= '0;
      locked_o <= 1'b0;
      holdover_o <= 1'b0;
      ref_lost_o <= 1'b0;
      step_o <= '0;
      e32_o <= '0;
    end else begin
      cur <= next;
      if (step_d.valid) begin
        step_age_q <= '0;
      end else if (step_age_q != '1) begin
        step_age_q <= step_age_q + 1'b1;
      end
      locked_o <= next.state == SERVO_LOCKED;
      holdover_o <= next.holdover;
      ref_lost_o <= next.state == SERVO_HOLDOVER;
      step_o <= step_d;
      e32_o <= err_i.e32;
    end
  end

  assign phase_err_o = cur.phase_err;
  assign events_o = cur.events;
  assign op_o = cur.op;
  assign first_o = cur.first;

  // Invariants
  // A step comes from ACQ_SECOND, or from ACQ_FIRST when the interval ends with the second edge
  `JD_FSM_ASSERT(a_step_from_pair,
                 step_o.valid |-> cur.state == SERVO_STEP && ($past
                 (cur.state == SERVO_ACQ_SECOND || (cur.state == SERVO_ACQ_FIRST && end_i))))
  `JD_FSM_ASSERT(a_one_step_per_acquisition, cur.state == SERVO_STEP && $past(cur.state)
                                             == SERVO_STEP |-> !step_o.valid)
  `JD_FSM_ASSERT(a_no_step_locked, step_o.valid |-> !locked_o)
  `JD_FSM_ASSERT(a_locked_clean, locked_o |-> !holdover_o && !ref_lost_o)
  `JD_FSM_ASSERT(
      a_flags_match,
      locked_o == (cur.state == SERVO_LOCKED) && ref_lost_o == (cur.state == SERVO_HOLDOVER))
  `JD_FSM_ASSERT(a_off_quiet, cur.state == SERVO_OFF |-> !holdover_o && op_o != WORD_LOOP)
  `JD_FSM_ASSERT(a_missing_counted, events_o.missing |-> $past(in_loop || acq_counting))
  `JD_FSM_ASSERT(a_gain_lose, !(events_o.lock_gained && events_o.lock_lost))

  // Missing intervals in acquisition
  logic acq_edge;
  assign acq_edge = acq_counting || cur.state == SERVO_ACQ_FIRST || cur.state == SERVO_HOLDOVER;

  `JD_FSM_ASSERT(a_acq_missing, $past(active_i && end_i && acq_counting) |-> events_o.missing)
  `JD_FSM_ASSERT(a_acq_first_present, $past(active_i && end_i && cur.state == SERVO_ACQ_FIRST)
                                      |-> !events_o.missing)
  `JD_FSM_ASSERT(a_active_clears_count, cur.state == SERVO_ACQ_WAIT && $past
                                        (cur.state == SERVO_OFF) |-> cur.miss_run == '0)
  `JD_FSM_ASSERT(a_acq_edge_clears_count, $past(active_i && err_i.valid && acq_edge)
                                          |-> cur.miss_run == '0)
  `JD_FSM_ASSERT(a_step_count_zero, cur.state == SERVO_STEP |-> cur.miss_run == '0)

  // Reference loss from any counting state. A timestamp that arrives with the interval end of the
  // loss returns the reference in the same cycle, so REF_LOST may not rise then.
  `JD_FSM_ASSERT(a_loss_sets_flag,
                 events_o.ref_loss |-> holdover_o && (ref_lost_o || events_o.ref_return))
  `JD_FSM_ASSERT(a_acq_loss_held, events_o.ref_loss && !$past(in_loop) |-> $past(acq_counting))
  `JD_FSM_ASSERT(a_acq_loss_raised, $past(active_i && end_i && acq_counting && !err_i.valid)
                                    && $past(miss_next >= loss_need) |-> ref_lost_o)

  `undef JD_FSM_ASSERT

endmodule
