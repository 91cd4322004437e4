// Time base

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_time_base (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  jd_pkg::tb_regs_t                         tb_regs_i,
    input  jd_pkg::step_t                            sw_step_i,
    input  jd_pkg::step_t                            servo_step_i,
    output jd_pkg::tai_t                             time_o,
    output jd_pkg::step_t                            step_o,
    output jd_pkg::step_t                            step_notice_o,
    output logic             [  jd_pkg::NsWidth-1:0] ref_phase_ns_o,
    output logic             [jd_pkg::FracWidth-1:0] ref_phase_frac_o,
    output logic                                     step_busy_o,
    output logic             [  jd_pkg::SerBins-1:0] pps_out_ser_o
);

  import jd_pkg::*;
  import jd_tb_pkg::*;

`ifndef SYNTHESIS
  `define JD_TB_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_TB_ASSERT(name, prop)
`endif

  localparam int unsigned TopBlock = (NsPerSecond - 64) / 64;
  localparam int unsigned NsMax = NsPerSecond - 1;

  addend_t addend1_q;
  addend_t addend2_q;
  addend_t addend3_q;
  logic [32:0] frac_pair_q;
  logic [NsWidth-1:0] interval_q;
  logic [ExtLatencyWidth-1:0] ser_latency_q;
  addend_t addend_snap_q;

  tai_t time_q;
  logic [SecWidth-1:0] sec_plus_q;
  logic carry_q;
  logic top_q;

  step_t servo_held_q;
  step_t servo_request;
  logic step_request;
  logic resync_request;
  logic addend_settled;
  logic start;
  logic early;
  logic restart;
  logic retry_q;
  step_t request;
  step_t step_pending;
  logic busy;
  logic [1:0] warmup_q;
  logic primed;
  logic blocked;
  logic x_preload;
  logic x_load;
  span_t x_value;
  place_t x_place_q;
  logic phase_preload;
  logic phase_load;
  span_t phase_value;
  place_t phase_place_q;
  span_t load_value;
  place_t load_place;
  place_t x_next_place;
  place_t phase_next_place;
  logic time_load;
  tai_t time_value;
  logic time_top;

  window_t pps_window;
  mult_t ser_lead;
  span_t tick_q;
  span_t phase_tick_q;
  mult_t phase_pair_q;
  logic [NsWidth-1:0] x_event_interval_q;
  logic [NsWidth-1:0] phase_event_interval_q;
  logic [NsWidth-1:0] phase_interval_q;
  logic [NsWidth-1:0] phase_interval_less_q;
  span_t x_event_q;
  span_t phase_event_q;
  logic interval_ok;
  logic pps_on_q;
  logic phase_on_q;

  logic [1:0] x_unused;
  logic signed [31:0] x_value_ns;
  logic x_carry;
  logic [31:0] x_frac;
  span_t x_count;
  span_t phase_count;
  logic [4:0] phase_unused;
  logic x_hit;
  logic [2:0] x_bin;
  logic phase_hit;
  logic signed [31:0] phase_ns;
  logic phase_carry;
  logic [31:0] phase_frac;
  logic phase_zero;
  logic [NsWidth-1:0] phase_base;
  logic phase_carry_in;
  logic pps_start;
  logic [SerBins-1:0] pps_word;
  logic unused;

  logic [33:0] frac_ahead;
  logic [4:0] step_ns;
  logic [6:0] low_sum;
  logic wrap;
  tai_t time_d;
  logic carry_d;
  logic top_d;

  // Delay the addend so the carry look-ahead sees this and the next cycle's value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addend1_q   <= '0;
      addend2_q   <= '0;
      addend3_q   <= '0;
      frac_pair_q <= '0;
    end else begin
      addend1_q   <= tb_regs_i.addend;
      addend2_q   <= addend1_q;
      addend3_q   <= addend2_q;
      frac_pair_q <= {1'b0, addend1_q.frac} + {1'b0, addend2_q.frac};
    end
  end

  // Keep steps out until the addend has reached the third delay register after reset
  // A sequence that starts earlier would advance its prediction by 64 addends of 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warmup_q <= '0;
    end else if (!primed) begin
      warmup_q <= warmup_q + 1'b1;
    end
  end

  assign primed  = warmup_q == 2'd3;
  assign blocked = busy || retry_q || !primed;

  // Hold a servo request that cannot start at once
  // A software request wins a free cycle because the control holds it until it is taken, while
  // the servo sends its request for one cycle only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      servo_held_q <= '0;
    end else if (!blocked && !sw_step_i.valid) begin
      servo_held_q <= '0;
    end else if (!servo_held_q.valid && servo_step_i.valid) begin
      servo_held_q <= servo_step_i;
    end
  end

  // Pick a step request or a resynchronization
  assign servo_request = servo_held_q.valid ? servo_held_q : servo_step_i;
  assign step_request = sw_step_i.valid || servo_request.valid;
  assign request = sw_step_i.valid ? sw_step_i : servo_request;
  assign resync_request = (tb_regs_i.ref_interval != interval_q)
                          || (tb_regs_i.ser_latency != ser_latency_q)
                          || (addend3_q != addend_snap_q);
  assign addend_settled = (addend1_q == tb_regs_i.addend) && (addend2_q == addend1_q)
                          && (addend3_q == addend2_q);
  assign start = retry_q ? !busy && addend_settled
                 : !blocked && (step_request || (resync_request && addend_settled));

  // Start a sequence again when its addend changes in its first two cycles
  // STEP_BUSY rises only after the start cycle, so the control still takes an ADDEND write set up
  // in that cycle. Such a write reaches the register two cycles later, and an earlier one can
  // still be in the delay registers, so the run of 64 addends would be predicted from a stale value.
  assign restart = early && (!addend_settled || addend3_q != addend_snap_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q <= 1'b0;
    end else if (restart) begin
      retry_q <= 1'b1;
    end else if (start) begin
      retry_q <= 1'b0;
    end
  end

  always_comb begin
    step_pending = request;
    step_pending.valid = step_request && (request.ns < 31'sd1_000_000_000)
                         && (request.ns > -31'sd1_000_000_000);
    if (!step_pending.valid) begin
      step_pending = '0;
    end
  end

  // Capture the settings that a resynchronization applies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= '0;
      ser_latency_q <= '0;
      addend_snap_q <= '0;
    end else if (start) begin
      interval_q <= tb_regs_i.ref_interval;
      ser_latency_q <= tb_regs_i.ser_latency;
      addend_snap_q <= addend3_q;
    end
  end

  jd_tb_scale u_ser_lead (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .addend_i(addend3_q),
      .factor_i({1'b0, tb_regs_i.ser_latency}),
      .product_o(ser_lead)
  );

  jd_tb_step u_step (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start),
      .restart_i(restart),
      .retry_i(retry_q),
      .step_i(step_pending),
      .time_i(time_q),
      .addend_i(addend3_q),
      .interval_i(tb_regs_i.ref_interval),
      .ser_lead_i(ser_lead),
      .busy_o(busy),
      .early_o(early),
      .step_notice_o(step_notice_o),
      .step_o(step_o),
      .x_preload_o(x_preload),
      .x_load_o(x_load),
      .x_value_o(x_value),
      .phase_preload_o(phase_preload),
      .phase_load_o(phase_load),
      .phase_value_o(phase_value),
      .time_load_o(time_load),
      .time_value_o(time_value),
      .time_top_o(time_top)
  );

  // Advance the fraction and look one carry ahead
  assign frac_ahead = {2'b00, time_q.frac} + {1'b0, frac_pair_q};
  assign carry_d = carry_q ? frac_ahead[33] : (frac_ahead[33] || frac_ahead[32]);

  // Roll the nanoseconds over inside the top 64 ns block only
  assign step_ns = {1'b0, addend3_q.ns} + 5'(carry_q);
  assign low_sum = {1'b0, time_q.ns[5:0]} + {2'b00, step_ns};
  assign wrap = top_q && low_sum[6];

  always_comb begin
    time_d.frac = time_q.frac + addend3_q.frac;
    if (wrap) begin
      time_d.ns = NsWidth'(low_sum[5:0]);
      time_d.sec = sec_plus_q;
      top_d = 1'b0;
    end else begin
      time_d.ns = time_q.ns + NsWidth'(step_ns);
      time_d.sec = time_q.sec;
      top_d = (time_q.ns[NsWidth-1:6] == (NsWidth - 6)'(TopBlock) && !low_sum[6])
              || (time_q.ns[NsWidth-1:6] == (NsWidth - 6)'(TopBlock - 1) && low_sum[6]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q  <= '0;
      carry_q <= 1'b0;
      top_q   <= 1'b0;
    end else if (time_load) begin
      time_q  <= time_value;
      carry_q <= ({1'b0, time_value.frac} + {1'b0, addend2_q.frac}) >= 33'h1_0000_0000;
      top_q   <= time_top;
    end else begin
      time_q  <= time_d;
      carry_q <= carry_d;
      top_q   <= top_d;
    end
  end

  // Keep the next second ready
  // Synthesis otherwise folds the rollover select into the carry-in of the 48-bit increment,
  // which puts the whole carry chain behind the rollover decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_plus_q <= SecWidth'(1);
    end else if (time_load) begin
      sec_plus_q <= time_value.sec + 1'b1;
    end else if (wrap) begin
      sec_plus_q <= sec_plus_q + 1'b1;
    end
  end

  // Form the countdown operands, each with the interval it was loaded for
  // The phase countdown runs one cycle ahead of the time, so it takes each addend one cycle before
  // the counter does. Its count then stays exact when the addend changes. Each event operand takes
  // its interval in the preload cycle, so a count that hits in its first cycle after the load adds
  // the new interval. The phase port keeps the old interval until the load, as its count does.
  assign interval_ok = (interval_q >= NsWidth'(RefIntervalMin))
                       && (interval_q <= NsWidth'(NsPerSecond));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
      phase_tick_q <= '0;
      phase_pair_q <= '0;
      x_event_interval_q <= '0;
      phase_event_interval_q <= '0;
      phase_interval_q <= '0;
      phase_interval_less_q <= '0;
      x_event_q <= '0;
      phase_event_q <= '0;
      pps_on_q <= 1'b0;
      phase_on_q <= 1'b0;
    end else begin
      tick_q <= span_neg_addend(addend2_q);
      phase_tick_q <= span_neg_addend(addend1_q);
      phase_pair_q <= mult_t'(addend1_q) + mult_t'(tb_regs_i.addend);
      x_event_q.frac <= span_neg_addend(addend2_q).frac;
      x_event_q.ns <= $signed({2'd0, x_event_interval_q}) + span_neg_addend(addend2_q).ns;
      phase_event_q.frac <= span_neg_addend(addend1_q).frac;
      phase_event_q.ns <= $signed({2'd0, phase_event_interval_q}) + span_neg_addend(addend1_q).ns;
      if (x_preload) begin
        x_event_interval_q <= interval_q;
      end
      if (x_load) begin
        pps_on_q <= interval_ok;
      end
      if (phase_preload) begin
        phase_event_interval_q <= interval_q;
      end
      if (phase_load) begin
        phase_interval_q <= interval_q;
        phase_interval_less_q <= interval_q - 1'b1;
        phase_on_q <= interval_ok;
      end
    end
  end

  // Judge each PPS count against this cycle's addend and eighths of the next one, which are the
  // two steps that the count and the time take from here
  jd_tb_window u_window (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .addend_i(addend1_q),
      .addend_next_i(tb_regs_i.addend),
      .window_o(pps_window)
  );

  // Place each loaded value with one shared set of comparators
  // The two preloads fall in different cycles, and each value stays until its load.
  assign load_value = phase_preload ? phase_value : x_value;
  assign load_place = place_load(load_value, pps_window);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_place_q <= '0;
      phase_place_q <= '0;
    end else begin
      if (x_preload) begin
        x_place_q <= load_place;
      end
      if (phase_preload) begin
        phase_place_q <= load_place;
      end
    end
  end

  // Place each running count one cycle ahead
  assign x_count.ns = x_value_ns;
  assign x_count.frac = x_frac;
  assign x_next_place = place_count(x_count, x_carry, pps_window);
  assign phase_count.ns = phase_ns;
  assign phase_count.frac = phase_frac;
  assign phase_next_place = place_count_range(phase_count, phase_carry, mult_t'(addend2_q) << 3,
                                              phase_pair_q << 3);

  // Count down to the next PPS edge, two cycles ahead of the port
  jd_tb_countdown u_pps_countdown (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tick_i(tick_q),
      .event_i(x_event_q),
      .alt_valid_i(1'b0),
      .alt_fresh_i(1'b0),
      .alt_i('0),
      .veto_i(1'b0),
      .next_place_i(x_next_place),
      .load_i(x_load),
      .load_value_i(x_value),
      .load_place_i(x_place_q),
      .alt_taken_o(x_unused[0]),
      .hit_o(x_hit),
      .bin_o(x_bin),
      .skip_o(x_unused[1]),
      .value_ns_o(x_value_ns),
      .value_carry_o(x_carry),
      .value_frac_o(x_frac)
  );

  assign pps_start = x_hit && pps_on_q && tb_regs_i.pps_width != '0;

  jd_tb_pulse_word u_pps_word (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(pps_start),
      .bin_i  (x_bin),
      .width_i(tb_regs_i.pps_width),
      .word_o (pps_word)
  );

  // Count down to the next interval boundary, one cycle ahead
  jd_tb_countdown u_phase_countdown (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tick_i(phase_tick_q),
      .event_i(phase_event_q),
      .alt_valid_i(1'b0),
      .alt_fresh_i(1'b0),
      .alt_i('0),
      .veto_i(1'b0),
      .next_place_i(phase_next_place),
      .load_i(phase_load),
      .load_value_i(phase_value),
      .load_place_i(phase_place_q),
      .alt_taken_o(phase_unused[0]),
      .hit_o(phase_hit),
      .bin_o(phase_unused[3:1]),
      .skip_o(phase_unused[4]),
      .value_ns_o(phase_ns),
      .value_carry_o(phase_carry),
      .value_frac_o(phase_frac)
  );

  // Turn the countdown into the phase of the next cycle
  assign phase_zero = (phase_frac == '0)
                      && ((phase_ns == '0 && !phase_carry) || (&phase_ns && phase_carry));
  assign phase_base = (phase_carry && phase_frac != '0) ? phase_interval_less_q : phase_interval_q;
  assign phase_carry_in = !phase_carry && phase_frac == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_phase_ns_o   <= '0;
      ref_phase_frac_o <= '0;
    end else if (!phase_on_q || phase_zero) begin
      ref_phase_ns_o   <= '0;
      ref_phase_frac_o <= '0;
    end else begin
      ref_phase_ns_o   <= phase_base + ~phase_ns[NsWidth-1:0] + NsWidth'(phase_carry_in);
      ref_phase_frac_o <= -phase_frac;
    end
  end

  // Register the port word
  // A pulse that runs into the next edge ends one bin early. For an edge in bin 0 that bin is
  // the last one of the word before, which is still in this register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_out_ser_o <= '0;
    end else begin
      pps_out_ser_o <= pps_word;
      if (pps_start && x_bin == '0) begin
        pps_out_ser_o[SerBins-1] <= 1'b0;
      end
    end
  end

  assign unused = ^{
    tb_regs_i.des_latency,
    frac_ahead[31:0],
    phase_hit,
    x_unused,
    phase_unused
  };

  assign time_o = time_q;
  assign step_busy_o = blocked;

  // Invariants
  `JD_TB_ASSERT(a_ns_range, time_q.ns <= NsWidth'(NsMax))
  `JD_TB_ASSERT(
      a_time_forward,
      time_load || time_d.sec != time_q.sec || {time_d.ns, time_d.frac} >= {time_q.ns, time_q.frac})
  `JD_TB_ASSERT(a_sec_plus, sec_plus_q == time_q.sec + 1'b1)
  `JD_TB_ASSERT(a_sec_step,
                time_load || time_d.sec == time_q.sec || time_d.sec == time_q.sec + 1'b1)
  `JD_TB_ASSERT(a_top_flag, top_q == (time_q.ns[NsWidth-1:6] == (NsWidth - 6)'(TopBlock)))
  `JD_TB_ASSERT(a_carry_flag,
                carry_q == (({1'b0, time_q.frac} + {1'b0, addend3_q.frac}) >= 33'h1_0000_0000))
  `JD_TB_ASSERT(a_step_notice, step_o.valid |-> busy)
  `JD_TB_ASSERT(a_servo_held_started, servo_held_q.valid ##1 !servo_held_q.valid |-> busy)
  `JD_TB_ASSERT(a_primed_stays, primed |=> primed)
  `JD_TB_ASSERT(a_addend_held, busy && !early |-> addend_settled && addend3_q == addend_snap_q)
  `JD_TB_ASSERT(a_retry_once, start && retry_q |=> !restart ##1 !restart)
  `JD_TB_ASSERT(a_preloads_apart, !(x_preload && phase_preload))
  `JD_TB_ASSERT(a_x_value_held, x_preload |=> x_load && $stable(x_value))
  `JD_TB_ASSERT(a_phase_value_held, phase_preload |=> phase_load && $stable(phase_value))
  // Each count's first event operand is formed in its load cycle from the interval it loads
  `JD_TB_ASSERT(a_x_event_interval, x_load |-> x_event_interval_q == interval_q)
  `JD_TB_ASSERT(a_phase_event_interval, phase_load |-> phase_event_interval_q == interval_q)
  `JD_TB_ASSERT(a_pps_edge_rises, pps_start && x_bin == '0 |=> !pps_out_ser_o[SerBins-1])
  // The phase port lags the interval register by one cycle, so it is checked against the last one
  `JD_TB_ASSERT(a_phase_range, !$past(phase_on_q) || ref_phase_ns_o < $past(phase_interval_q))

  `undef JD_TB_ASSERT

endmodule
