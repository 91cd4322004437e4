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
    output logic signed           [jd_pkg::ServoErrWidth-1:0] e16_o,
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

  servo_state_e state_q;
  servo_state_e state_d;
  logic seen_q;
  logic seen_d;
  logic [7:0] lock_run_q;
  logic [7:0] lock_run_d;
  logic [7:0] miss_run_q;
  logic [7:0] miss_run_d;
  logic holdover_q;
  logic holdover_d;
  logic signed [ServoErrWidth-1:0] first_q;
  logic signed [ServoErrWidth-1:0] first_d;
  logic signed [31:0] phase_err_d;
  logic [AgeWidth-1:0] step_age_q;
  servo_events_t events_d;
  step_t step_d;
  servo_op_e op_d;

  logic [8:0] lock_need;
  logic [8:0] loss_need;
  logic [8:0] lock_next;
  logic [8:0] miss_next;

  assign lock_need = (lock_count_i == '0) ? 9'd1 : {1'b0, lock_count_i};
  assign loss_need = (loss_count_i == '0) ? 9'd1 : {1'b0, loss_count_i};
  assign miss_next = {1'b0, miss_run_q} + 9'd1;

  always_comb begin
    state_d = state_q;
    seen_d = seen_q;
    lock_run_d = lock_run_q;
    miss_run_d = miss_run_q;
    holdover_d = holdover_q;
    first_d = first_q;
    phase_err_d = phase_err_o;
    events_d = '0;
    step_d = '0;
    op_d = WORD_NONE;
    lock_next = '0;

    if (!active_i) begin
      state_d = SERVO_OFF;
      holdover_d = 1'b0;
      events_d.lock_lost = (state_q == SERVO_LOCKED);
    end else if (state_q == SERVO_OFF) begin
      state_d = SERVO_ACQ_WAIT;
      seen_d = 1'b0;
      op_d = WORD_SEED;
    end else begin

      // Close the interval first
      if (end_i) begin
        case (state_q)
          SERVO_ACQ_FIRST: state_d = SERVO_ACQ_SECOND;
          SERVO_ACQ_SECOND: state_d = SERVO_ACQ_WAIT;
          SERVO_STEP: begin
            if (step_age_q >= AgeWidth'(StepSettle)) begin
              state_d = SERVO_TRACK;
              lock_run_d = '0;
              miss_run_d = '0;
            end
          end
          SERVO_TRACK, SERVO_LOCKED: begin
            if (!seen_q) begin
              events_d.missing = 1'b1;
              miss_run_d = (miss_run_q == '1) ? miss_run_q : miss_next[7:0];
              if (state_q == SERVO_TRACK) begin
                lock_run_d = '0;
              end
              if (miss_next >= loss_need) begin
                state_d = SERVO_HOLDOVER;
                holdover_d = 1'b1;
                op_d = WORD_HOLD;
                events_d.ref_loss = 1'b1;
                events_d.lock_lost = (state_q == SERVO_LOCKED);
              end
            end
          end
          default: ;
        endcase
        seen_d = 1'b0;
      end

      // Then take the timestamp in the new interval
      if (err_i.valid) begin
        case (state_d)
          SERVO_ACQ_WAIT, SERVO_ACQ_FIRST: begin
            state_d = SERVO_ACQ_FIRST;
            first_d = err_i.e16;
            phase_err_d = err_i.e32;
          end
          SERVO_ACQ_SECOND: begin
            state_d = SERVO_STEP;
            holdover_d = 1'b0;
            op_d = WORD_FREQ;
            phase_err_d = err_i.e32;
            step_d.valid = 1'b1;
            step_d.ns = err_i.step_ns;
            step_d.frac = err_i.step_frac;
          end
          SERVO_TRACK: begin
            if (seen_d) begin
              events_d.doubled = 1'b1;
            end else begin
              seen_d = 1'b1;
              miss_run_d = '0;
              phase_err_d = err_i.e32;
              if (err_i.out_of_range) begin
                state_d = SERVO_ACQ_FIRST;
                first_d = err_i.e16;
              end else begin
                op_d = WORD_LOOP;
                lock_next = {1'b0, lock_run_d} + 9'd1;
                if (!err_i.under) begin
                  lock_run_d = '0;
                end else if (lock_next >= lock_need) begin
                  state_d = SERVO_LOCKED;
                  lock_run_d = '0;
                  events_d.lock_gained = 1'b1;
                end else begin
                  lock_run_d = lock_next[7:0];
                end
              end
            end
          end
          SERVO_LOCKED: begin
            if (!err_i.in_window) begin
              events_d.outside = 1'b1;
            end else if (seen_d) begin
              events_d.doubled = 1'b1;
            end else begin
              seen_d = 1'b1;
              miss_run_d = '0;
              phase_err_d = err_i.e32;
              if (err_i.out_of_range) begin
                state_d = SERVO_ACQ_FIRST;
                first_d = err_i.e16;
                events_d.lock_lost = 1'b1;
              end else begin
                op_d = WORD_LOOP;
                if (!err_i.under) begin
                  state_d = SERVO_TRACK;
                  lock_run_d = '0;
                  events_d.lock_lost = 1'b1;
                end
              end
            end
          end
          SERVO_HOLDOVER: begin
            state_d = SERVO_ACQ_FIRST;
            first_d = err_i.e16;
            phase_err_d = err_i.e32;
            events_d.ref_return = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // Register the state, flags and strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SERVO_OFF;
      seen_q <= 1'b0;
      lock_run_q <= '0;
      miss_run_q <= '0;
      holdover_q <= 1'b0;
      first_q <= '0;
      step_age_q <= '0;
      locked_o <= 1'b0;
      holdover_o <= 1'b0;
      ref_lost_o <= 1'b0;
      phase_err_o <= '0;
      step_o <= '0;
      events_o <= '0;
      op_o <= WORD_NONE;
      e16_o <= '0;
      e32_o <= '0;
    end else begin
      state_q <= state_d;
      seen_q <= seen_d;
      lock_run_q <= lock_run_d;
      miss_run_q <= miss_run_d;
      holdover_q <= holdover_d;
      first_q <= first_d;
      if (step_d.valid) begin
        step_age_q <= '0;
      end else if (step_age_q != '1) begin
        step_age_q <= step_age_q + 1'b1;
      end
      locked_o <= state_d == SERVO_LOCKED;
      holdover_o <= holdover_d;
      ref_lost_o <= state_d == SERVO_HOLDOVER;
      phase_err_o <= phase_err_d;
      step_o <= step_d;
      events_o <= events_d;
      op_o <= op_d;
      e16_o <= err_i.e16;
      e32_o <= err_i.e32;
    end
  end

  assign first_o = first_q;

  // Invariants
  `JD_FSM_ASSERT(a_step_from_pair, step_o.valid |-> state_q == SERVO_STEP && $past(state_q)
                                   == SERVO_ACQ_SECOND)
  `JD_FSM_ASSERT(a_one_step_per_acquisition, state_q == SERVO_STEP && $past(state_q)
                                             == SERVO_STEP |-> !step_o.valid)
  `JD_FSM_ASSERT(a_no_step_locked, step_o.valid |-> !locked_o)
  `JD_FSM_ASSERT(a_locked_clean, locked_o |-> !holdover_o && !ref_lost_o)
  `JD_FSM_ASSERT(a_flags_match,
                 locked_o == (state_q == SERVO_LOCKED) && ref_lost_o == (state_q == SERVO_HOLDOVER))
  `JD_FSM_ASSERT(a_off_quiet, state_q == SERVO_OFF |-> !holdover_o && op_o != WORD_LOOP)
  `JD_FSM_ASSERT(a_missing_in_loop, events_o.missing |-> $past
                                    (state_q == SERVO_TRACK || state_q == SERVO_LOCKED))
  `JD_FSM_ASSERT(a_gain_lose, !(events_o.lock_gained && events_o.lock_lost))

  `undef JD_FSM_ASSERT

endmodule
