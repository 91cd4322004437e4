// Time base formal harness

module jd_time_base_formal (
    input logic                          clk_i,
    input logic                          setup_i,
    input logic [                   2:0] target_i,
    input jd_pkg::tb_regs_t              regs_i,
    input logic                          loop_en_i,
    input jd_pkg::step_t                 step_fields_i,
    input jd_pkg::step_t                 servo_step_i
);

  import jd_pkg::*;

  localparam int unsigned StepNotice = 7;

  // Check a property: assert it, or assume it once another task has proved it, or leave it
  // out where a task only shows that a case is reached
  // The placement tasks leave the time's own properties to the other tasks. They still assert the
  // sequence invariants marked JD_TBF_HOLD, which their load placement needs.
`ifdef REACH
  `define JD_TBF_CHECK(expr)
  `define JD_TBF_EXACT(expr)
  `define JD_TBF_HOLD(expr)
`elsif PLACE
  `define JD_TBF_CHECK(expr)
  `define JD_TBF_EXACT(expr)
  `define JD_TBF_HOLD(expr) assert (expr)
`elsif EXACT
  `define JD_TBF_CHECK(expr) assume (expr)
  `define JD_TBF_EXACT(expr) assert (expr)
  `define JD_TBF_HOLD(expr) assume (expr)
`elsif INDUCTION
  `define JD_TBF_CHECK(expr) assert (expr)
  `define JD_TBF_EXACT(expr)
  `define JD_TBF_HOLD(expr) assert (expr)
`else
  `define JD_TBF_CHECK(expr) assert (expr)
  `define JD_TBF_EXACT(expr) assert (expr)
  `define JD_TBF_HOLD(expr) assert (expr)
`endif

  // Registers that an APB write can address
  localparam logic [2:0] TargetAddendNs = 3'd0;
  localparam logic [2:0] TargetAddendFrac = 3'd1;
  localparam logic [2:0] TargetRefInterval = 3'd2;
  localparam logic [2:0] TargetLatency = 3'd3;
  localparam logic [2:0] TargetPpsWidth = 3'd4;
  localparam logic [2:0] TargetStepFields = 3'd5;
  localparam logic [2:0] TargetCmdStep = 3'd6;
  localparam logic [2:0] TargetServoCtrl = 3'd7;

  // Accept the smallest, the product and the largest fractions and the one above the smallest
  function automatic logic frac_choice(logic [FracWidth-1:0] frac);
    return frac == 32'h0000_0000 || frac == 32'h0000_0001 || frac == 32'hE000_0000
           || frac == 32'hFFFF_FFFF;
  endfunction

  // Accept a microsecond, a millisecond and a second as the reference interval
  function automatic logic interval_choice(logic [NsWidth-1:0] interval);
    return interval == 30'd1_000 || interval == 30'd1_000_000 || interval == 30'd1_000_000_000;
  endfunction

  // Hold reset for the first two cycles
  logic [1:0] reset_count = '0;
  logic rst_n;
  always_ff @(posedge clk_i) if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  assign rst_n = reset_count == 2'd3;

  // Control registers, free at the start and changed only by accepted writes
  tb_regs_t tb_regs_q;
  logic loop_en_q;
  logic loop_en_past_q;
  step_t step_fields_q;
  logic sw_valid_q;

  // Device under proof
  step_t sw_step;
  tai_t time_now;
  step_t step;
  logic [NsWidth-1:0] ref_phase_ns;
  logic [FracWidth-1:0] ref_phase_frac;
  logic step_busy;
  logic [SerBins-1:0] pps_out_ser;

  always_comb begin
    sw_step = step_fields_q;
    sw_step.valid = sw_valid_q;
  end

  jd_time_base u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tb_regs_i       (tb_regs_q),
      .sw_step_i       (sw_step),
      .servo_step_i    (servo_step_i),
      .time_o          (time_now),
      .step_o          (step),
      .ref_phase_ns_o  (ref_phase_ns),
      .ref_phase_frac_o(ref_phase_frac),
      .step_busy_o     (step_busy),
      .pps_out_ser_o   (pps_out_ser)
  );

  // Decide each write in its setup cycle by the refusal rules of the registers section
  logic status_busy;
  logic step_nonzero;
  logic refuse_step_busy;
  logic refuse_loop_en;
  logic refused;

  assign status_busy = step_busy || sw_valid_q;
  assign step_nonzero = step_fields_q.ns != '0 || step_fields_q.frac != '0;

  always_comb begin
    refuse_step_busy = 1'b0;
    refuse_loop_en = 1'b0;
    case (target_i)
      TargetAddendNs, TargetAddendFrac: begin
        refuse_step_busy = status_busy;
        refuse_loop_en = loop_en_q;
      end
      TargetRefInterval, TargetLatency: refuse_loop_en = loop_en_q;
      TargetCmdStep: begin
        refuse_step_busy = status_busy;
        refuse_loop_en = loop_en_q && step_nonzero;
      end
      default: ;
    endcase
  end

  assign refused = refuse_step_busy || refuse_loop_en;

  // Apply an accepted write at the end of its access cycle
  logic access_q;
  logic taken_q;
  logic [2:0] target_q;
  tb_regs_t data_q;
  logic loop_en_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      sw_valid_q <= 1'b0;
    end else begin
      access_q <= setup_i;
      sw_valid_q <= (access_q && taken_q && target_q == TargetCmdStep) || (sw_valid_q && step_busy);
    end
    taken_q <= !refused;
    target_q <= target_i;
    data_q <= regs_i;
    loop_en_data_q <= loop_en_i;
    loop_en_past_q <= loop_en_q;

    if (rst_n && access_q && taken_q) begin
      case (target_q)
        TargetAddendNs: tb_regs_q.addend.ns <= data_q.addend.ns;
        TargetAddendFrac: tb_regs_q.addend.frac <= data_q.addend.frac;
        TargetRefInterval: tb_regs_q.ref_interval <= data_q.ref_interval;
        TargetLatency: begin
          tb_regs_q.ser_latency <= data_q.ser_latency;
          tb_regs_q.des_latency <= data_q.des_latency;
        end
        TargetPpsWidth: tb_regs_q.pps_width <= data_q.pps_width;
        TargetServoCtrl: loop_en_q <= loop_en_data_q;
        default: ;
      endcase
    end
  end

  // Load the step registers at the end of their access cycle
  step_t step_data_q;

  always_ff @(posedge clk_i) begin
    step_data_q <= step_fields_i;
    if (rst_n && access_q && target_q == TargetStepFields) step_fields_q <= step_data_q;
  end

  // Remember the last cycle's time and the step notices of the last seven cycles
  logic prev_valid_q;
  tai_t prev_time_q;
  logic [StepNotice-1:0] notice_q;
  step_t [StepNotice-1:0] notice_step_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      notice_q <= '0;
    end else begin
      prev_valid_q <= 1'b1;
      notice_q <= {notice_q[StepNotice-2:0], step.valid};
    end
    notice_step_q[0] <= step;
    for (int i = 1; i < StepNotice; i++) notice_step_q[i] <= notice_step_q[i-1];
    prev_time_q <= time_now;
  end

`ifdef INDUCTION
  // Flat sums of the step sequence and of the time since its snapshot, in 2^-32 ns
  localparam int unsigned TopBlock = (NsPerSecond - 64) / 64;
  localparam int unsigned FlatWidth = 72;

  typedef logic signed [FlatWidth-1:0] flat_t;

  function automatic logic signed [35:0] ns_wide(logic signed [32:0] ns);
    return 36'(ns);
  endfunction

  function automatic flat_t stage_flat(logic signed [35:0] ns, logic signed [2:0] adjust);
    return ((flat_t'(ns) + flat_t'(adjust) * flat_t'(NsPerSecond)) <<< 32)
           + flat_t'({1'b0, u_dut.u_step.frac_q});
  endfunction

  logic [5:0] sequence_count;
  logic [32:0] stage_frac_sum;
  logic signed [33:0] stage_ns_sum;
  flat_t stage_total;
  logic [SecWidth-1:0] elapsed_sec;
  flat_t elapsed;
  flat_t addend_flat;
  logic [41:0] elapsed_expect;
  logic addend_landing;

  assign sequence_count = u_dut.u_step.count_q;
  assign stage_frac_sum = {1'b0, u_dut.u_step.snap_q.frac} + {1'b0, u_dut.u_step.request_q.frac};
  assign stage_ns_sum = 34'(u_dut.u_step.snap_q.ns) + 34'(u_dut.u_step.request_q.ns);
  assign addend_flat = flat_t'({u_dut.u_step.addend_q.ns, u_dut.u_step.addend_q.frac});
  assign stage_total = (flat_t'(stage_ns_sum) <<< 32) + flat_t'(stage_frac_sum)
                       + (addend_flat <<< 6);
  assign elapsed_sec = time_now.sec - u_dut.u_step.snap_q.sec;
  assign elapsed = ((flat_t'(time_now.ns) + (elapsed_sec[0] ? flat_t'(NsPerSecond) : flat_t'(0))
                    - flat_t'(u_dut.u_step.snap_q.ns)) <<< 32)
                   + flat_t'(time_now.frac) - flat_t'(u_dut.u_step.snap_q.frac);
  assign elapsed_expect = 42'({u_dut.u_step.addend_q.ns, u_dut.u_step.addend_q.frac})
                          * 42'(sequence_count);
  assign addend_landing = access_q && taken_q
                          && (target_q == TargetAddendNs || target_q == TargetAddendFrac);
`endif

  // Control rules as assumptions
  always_comb begin
    if (rst_n) begin
      // Registers: one APB transfer at a time, a setup cycle followed by its access cycle
      if (access_q) r_one_transfer : assume (!setup_i);

      // Counting: ADDEND lies from 1 ns to below 8 ns
      r_addend_range : assume (tb_regs_q.addend.ns >= 4'd1 && tb_regs_q.addend.ns < 4'd8);
      if (setup_i && target_i == TargetAddendNs) begin
        r_addend_write_range : assume (regs_i.addend.ns >= 4'd1 && regs_i.addend.ns < 4'd8);
      end

`ifdef FRAC_SET
      // Not a control rule: take the fraction from four values, which keeps the sums concrete
      n_frac_set : assume (frac_choice(tb_regs_q.addend.frac));
      if (setup_i && target_i == TargetAddendFrac) begin
        n_frac_write_set : assume (frac_choice(regs_i.addend.frac));
      end
`endif

`ifdef PLACE_INTERVAL_HIT
      // Not a control rule: take REF_INTERVAL from three of the divisors of 10^9 that the
      // specification allows
      n_interval_set : assume (interval_choice(tb_regs_q.ref_interval));
      if (setup_i && target_i == TargetRefInterval) begin
        n_interval_write_set : assume (interval_choice(regs_i.ref_interval));
      end
`endif

      // Time steps: do not write STEP_SEC, STEP_NS or STEP_FRAC while STATUS.STEP_BUSY is 1
      if (setup_i && target_i == TargetStepFields) r_step_registers_held : assume (!status_busy);

      // PPS servo: a servo step only while the loop ran in the cycle before
      if (servo_step_i.valid) r_servo_step_loop : assume (loop_en_past_q);

    end else begin
      assume (!setup_i && !servo_step_i.valid);
    end
  end

  // Follow the counting rule: the addend on the register four cycles back, 0 before reset ends
  addend_t [3:0] addend_past_q;
  logic loaded_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      addend_past_q <= '0;
      loaded_q <= 1'b0;
    end else begin
      addend_past_q <= {addend_past_q[2:0], tb_regs_q.addend};
      loaded_q <= u_dut.time_load;
    end
  end

  // Advance a time by an addend and a step, with the nanoseconds brought below 10^9
  function automatic tai_t advance(tai_t from, addend_t addend, step_t amount);
    logic [33:0] frac_sum;
    logic signed [33:0] ns_sum;
    logic signed [2:0] adjust;
    tai_t result;
    frac_sum = {2'b00, from.frac} + {2'b00, addend.frac} + {2'b00, amount.frac};
    ns_sum = {4'd0, from.ns} + {30'd0, addend.ns} + {{3{amount.ns[NsWidth]}}, amount.ns}
             + {32'd0, frac_sum[33:32]};
    adjust = 3'sd0;
    if (ns_sum < 34'sd0) begin
      ns_sum = ns_sum + 34'sd1_000_000_000;
      adjust = -3'sd1;
    end
    if (ns_sum >= 34'sd1_000_000_000) begin
      ns_sum = ns_sum - 34'sd1_000_000_000;
      adjust = 3'sd1;
    end
    if (ns_sum >= 34'sd1_000_000_000) begin
      ns_sum = ns_sum - 34'sd1_000_000_000;
      adjust = 3'sd2;
    end
    result.frac = frac_sum[31:0];
    result.ns = ns_sum[NsWidth-1:0];
    result.sec = from.sec + amount.sec + {{(SecWidth - 3) {adjust[2]}}, adjust};
    return result;
  endfunction

`ifdef REACH_ADDEND
  // Remember the addend that the counter used in the last cycle
  addend_t addend_used_q;

  always_ff @(posedge clk_i) addend_used_q <= u_dut.addend3_q;
`endif

  // Time is stepped only in the cycle that the notice names
  logic stepped;
  logic sec_wrapped;
  step_t applied;
  logic forward;
  logic [SecWidth-1:0] sec_gain;

  assign stepped = notice_q[StepNotice-1];
  assign sec_wrapped = (prev_time_q.sec == '1) && (time_now.sec == '0);
  assign applied = notice_step_q[StepNotice-1];
  assign forward = applied.sec >= 0 && applied.ns >= 0
                   && applied.sec < 48'sh4000_0000_0000;
  assign sec_gain = time_now.sec - prev_time_q.sec;

  always_comb begin
    if (rst_n) begin
      `JD_TBF_CHECK(time_now.ns < 30'(NsPerSecond));
      if (prev_valid_q && !stepped && !sec_wrapped) `JD_TBF_CHECK(time_now >= prev_time_q);

      // A step or resynchronization lands on the time that counting alone gives, plus the step
      if (prev_valid_q && loaded_q) begin
        `JD_TBF_EXACT(time_now == advance(prev_time_q, addend_past_q[3], stepped ? applied : '0));
      end

      // A forward step never moves the time back
      if (prev_valid_q && stepped && forward) begin
        `JD_TBF_CHECK((sec_gain != '0 && !sec_gain[SecWidth-1])
                || (sec_gain == '0 && {time_now.ns, time_now.frac}
                    >= {prev_time_q.ns, prev_time_q.frac}));
      end

`ifdef INDUCTION
      // Invariants of the counter
      `JD_TBF_CHECK(u_dut.sec_plus_q == time_now.sec + 1'b1);
      `JD_TBF_CHECK(u_dut.top_q == (time_now.ns[NsWidth-1:6] == (NsWidth - 6)'(TopBlock)));
      `JD_TBF_CHECK(u_dut.carry_q == (({1'b0, time_now.frac} + {1'b0, u_dut.addend3_q.frac})
                                >= 33'h1_0000_0000));
      `JD_TBF_CHECK(u_dut.frac_pair_q == {1'b0, u_dut.addend2_q.frac} + {1'b0, u_dut.addend3_q.frac});

      // The addend delay registers follow the register, and a sequence runs on one addend
      `JD_TBF_HOLD(u_dut.addend1_q == addend_past_q[0]);
      `JD_TBF_HOLD(u_dut.addend2_q == addend_past_q[1]);
      `JD_TBF_HOLD(u_dut.addend3_q == addend_past_q[2]);
      if (sequence_count != '0) `JD_TBF_HOLD(u_dut.addend_snap_q == u_dut.u_step.addend_q);
      if (sequence_count > 6'd2) begin
        `JD_TBF_HOLD(u_dut.addend3_q == u_dut.u_step.addend_q);
        `JD_TBF_HOLD(u_dut.addend2_q == u_dut.u_step.addend_q);
        `JD_TBF_HOLD(u_dut.addend1_q == u_dut.u_step.addend_q);
        `JD_TBF_HOLD(tb_regs_q.addend == u_dut.u_step.addend_q);
      end

      // No addend write lands after the second cycle of a sequence or while it waits to restart
      if (sequence_count >= 6'd2 || u_dut.retry_q) `JD_TBF_HOLD(!addend_landing);
      if (u_dut.retry_q) `JD_TBF_HOLD(sequence_count == '0);

      // The time has advanced by one addend per cycle since the snapshot
      if (sequence_count != '0) begin
        `JD_TBF_CHECK(elapsed_sec == '0 || elapsed_sec == SecWidth'(1));
        `JD_TBF_CHECK(elapsed == flat_t'(elapsed_expect));
      end

      // The sequence builds the stepped time in stages
      if (sequence_count >= 6'd2) `JD_TBF_CHECK(stage_frac_sum[32] == u_dut.u_step.carry1_q);
      if (sequence_count == 6'd2) `JD_TBF_CHECK(u_dut.u_step.frac_q == stage_frac_sum[31:0]);
      if (sequence_count >= 6'd3) begin
        `JD_TBF_CHECK({u_dut.u_step.carry2_q, u_dut.u_step.frac_q}
                == {1'b0, stage_frac_sum[31:0]} + {1'b0, u_dut.u_step.run_frac});
      end
      if (sequence_count == 6'd4) begin
        `JD_TBF_CHECK(u_dut.u_step.ns_q == 33'(stage_ns_sum) + 33'(u_dut.u_step.carry1_q));
      end
      if (sequence_count == 6'd5) begin
        `JD_TBF_CHECK(stage_flat(ns_wide(u_dut.u_step.ns_q), 3'sd0) == stage_total);
      end
      if (sequence_count == 6'd6 || sequence_count == 6'd7) begin
        `JD_TBF_CHECK(stage_flat(ns_wide(u_dut.u_step.ns_q), u_dut.u_step.adjust_q) == stage_total);
        `JD_TBF_CHECK(u_dut.u_step.adjust_q >= 3'sd0 && u_dut.u_step.adjust_q <= 3'sd2);
        if (u_dut.u_step.adjust_q != 3'sd0) `JD_TBF_CHECK(!u_dut.u_step.ns_q[32]);
      end
      if (sequence_count >= 6'd5 && sequence_count <= 6'd7) begin
        `JD_TBF_CHECK(u_dut.u_step.ns_q > -33'sd1_000_000_000);
      end
      if (sequence_count == 6'd6) begin
        `JD_TBF_CHECK(u_dut.u_step.ns_q < (u_dut.u_step.adjust_q == 3'sd0 ? 33'sd1_000_000_000 :
                                     33'sd2_000_000_000));
      end
      if (sequence_count == 6'd7) `JD_TBF_CHECK(u_dut.u_step.ns_q < 33'sd1_000_000_000);
      if (sequence_count >= 6'd8) begin
        `JD_TBF_CHECK(stage_flat({6'd0, u_dut.u_step.new_ns_q}, u_dut.u_step.adjust_q) == stage_total);
        `JD_TBF_CHECK(u_dut.u_step.new_ns_q < 30'(NsPerSecond));
        `JD_TBF_CHECK(u_dut.u_step.adjust_q >= -3'sd1 && u_dut.u_step.adjust_q <= 3'sd2);
      end
      if (sequence_count >= 6'd45) begin
        `JD_TBF_CHECK(u_dut.u_step.sec_low_q == {1'b0, u_dut.u_step.snap_q.sec[23:0]}
                + {1'b0, u_dut.u_step.request_q.sec[23:0]});
      end
      if (sequence_count >= 6'd46) begin
        `JD_TBF_CHECK(u_dut.u_step.sec_high_q == u_dut.u_step.snap_q.sec[47:24]
                + u_dut.u_step.request_q.sec[47:24] + 24'(u_dut.u_step.sec_low_q[24]));
      end
      if (sequence_count >= 6'd47) begin
        `JD_TBF_CHECK(u_dut.u_step.new_sec_low_q == {1'b0, u_dut.u_step.sec_low_q[23:0]}
                + {1'b0, u_dut.u_step.adjust_wide[23:0]});
      end
      if (sequence_count >= 6'd48) begin
        `JD_TBF_CHECK({u_dut.u_step.new_sec_high_q, u_dut.u_step.new_sec_low_q[23:0]}
                == u_dut.u_step.snap_q.sec + u_dut.u_step.request_q.sec
                + u_dut.u_step.adjust_wide);
      end
      if (sequence_count >= 6'd49) begin
        `JD_TBF_CHECK(u_dut.u_step.top_flag_q
                == (u_dut.u_step.new_ns_q[NsWidth-1:6] == (NsWidth - 6)'(TopBlock)));
      end
      if (sequence_count != '0 || u_dut.retry_q) begin
        `JD_TBF_CHECK(u_dut.u_step.request_q.valid || u_dut.u_step.request_q == '0);
        `JD_TBF_CHECK(u_dut.u_step.snap_q.ns < 30'(NsPerSecond));
        `JD_TBF_CHECK(u_dut.u_step.request_q.ns < 31'sd1_000_000_000);
        `JD_TBF_CHECK(u_dut.u_step.request_q.ns > -31'sd1_000_000_000);
      end
`endif

`ifdef REACH_STEP_BACK
      // Deliberately false, to show that a backward step takes place within the depth
      assert (!(prev_valid_q && stepped && time_now < prev_time_q));
`endif
`ifdef REACH_ADDEND
      // Deliberately false, to show that the counter takes a written addend within the depth
      assert (!(prev_valid_q && addend_used_q.ns != '0 && u_dut.addend3_q != addend_used_q));
`endif
`ifdef REACH_ROLLOVER
      // Deliberately false, to show that the nanoseconds roll over within the depth
      assert (!(prev_valid_q && !stepped && time_now.sec != prev_time_q.sec));
`endif
    end
  end

`ifdef PLACE
  // Flat countdown values in 2^-32 ns, wide enough for eight times a count
  typedef logic signed [67:0] wide_t;

  localparam jd_tb_pkg::mult_t MultOne = 1;

  function automatic wide_t count_flat(logic signed [31:0] ns, logic carry, logic [31:0] frac);
    return (wide_t'(ns) <<< 32) + (wide_t'(carry) <<< 32) + wide_t'({1'b0, frac});
  endfunction

  function automatic wide_t addend_wide(addend_t addend);
    return wide_t'({1'b0, addend});
  endfunction

  function automatic wide_t interval_wide(logic [NsWidth-1:0] interval);
    return wide_t'(interval) <<< 32;
  endfunction

  function automatic logic interval_in_range(logic [NsWidth-1:0] interval);
    return interval >= NsWidth'(jd_tb_pkg::RefIntervalMin) && interval <= NsWidth'(NsPerSecond);
  endfunction

  // Multiply an addend by a bin number with shifts only
  function automatic wide_t bin_times(logic [2:0] bin, wide_t addend);
    return (bin[0] ? addend : '0) + (bin[1] ? addend <<< 1 : '0) + (bin[2] ? addend <<< 2 : '0);
  endfunction

  wide_t pps_left;
  wide_t pps_step;
  wide_t pps_bin_start;
  wide_t pps_event_interval;
  wide_t phase_left;
  wide_t phase_step;
  wide_t phase_event_interval;

  assign pps_left = count_flat(u_dut.u_pps_countdown.count_q.ns, u_dut.u_pps_countdown.carry_q,
                               u_dut.u_pps_countdown.count_q.frac);
  assign pps_step = addend_wide(u_dut.addend3_q);
  assign pps_bin_start = bin_times(u_dut.u_pps_countdown.bin_q, pps_step);
  assign phase_left = count_flat(u_dut.u_phase_countdown.count_q.ns,
                                 u_dut.u_phase_countdown.carry_q,
                                 u_dut.u_phase_countdown.count_q.frac);
  assign phase_step = addend_wide(u_dut.addend2_q);

  // Recover the interval in each event operand by adding back the addend that it takes off
  assign pps_event_interval = count_flat(u_dut.x_event_q.ns, 1'b0, u_dut.x_event_q.frac)
                              + pps_step;
  assign phase_event_interval = count_flat(u_dut.phase_event_q.ns, 1'b0, u_dut.phase_event_q.frac)
                                + phase_step;

  // Keep both countdowns, the phase port, their enables and the counter's addend of last cycle
  logic pps_on_past_q;
  logic pps_load_past_q;
  logic pps_hit_past_q;
  wide_t pps_left_past_q;
  logic [NsWidth-1:0] pps_interval_past_q;
  wide_t pps_expect;
  logic [1:0] phase_on_past_q;
  logic time_load_past_q;
  logic [NsWidth-1:0] interval_past_q;
  logic [NsWidth+FracWidth-1:0] phase_past_q;
  addend_t addend_used_past_q;
  logic [NsWidth+FracWidth:0] phase_sum;
  logic [NsWidth+FracWidth:0] phase_wrap;
  logic [NsWidth+FracWidth:0] phase_expect;

  // Keep the interval of each PPS load
  logic [NsWidth-1:0] pps_interval_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      pps_on_past_q <= 1'b0;
      phase_on_past_q <= '0;
      pps_interval_q <= '0;
    end else begin
      pps_on_past_q <= u_dut.pps_on_q;
      phase_on_past_q <= {phase_on_past_q[0], u_dut.phase_on_q};
      if (u_dut.x_load) pps_interval_q <= u_dut.interval_q;
    end
    pps_load_past_q <= u_dut.x_load;
    pps_hit_past_q <= u_dut.u_pps_countdown.hit_q;
    pps_left_past_q <= pps_left;
    pps_interval_past_q <= pps_interval_q;
    time_load_past_q <= u_dut.time_load;
    interval_past_q <= u_dut.phase_interval_q;
    phase_past_q <= {ref_phase_ns, ref_phase_frac};
    addend_used_past_q <= u_dut.addend3_q;
  end

  // Advance the last PPS count by minus the counter's increment, and by the interval after a hit
  assign pps_expect = pps_left_past_q - addend_wide(addend_used_past_q)
                      + (pps_hit_past_q ? interval_wide(pps_interval_past_q) : '0);

  // Advance the last phase by the counter's increment, modulo the interval
  assign phase_sum = {1'b0, phase_past_q} + (NsWidth + FracWidth + 1)'(addend_used_past_q);
  assign phase_wrap = {1'b0, interval_past_q, FracWidth'(0)};
  assign phase_expect = (phase_sum >= phase_wrap) ? phase_sum - phase_wrap : phase_sum;

  always_comb begin
    if (rst_n) begin
`ifndef PLACE_INTERVAL_HIT
      // A PPS hit lies within the increment that follows it, in the bin that it names
      if (u_dut.u_pps_countdown.hit_q) begin
        p_pps_hit_range : assert (pps_left >= 0 && pps_left < pps_step);
        p_pps_hit_bin : assert ((pps_left <<< 3) >= pps_bin_start
                                && (pps_left <<< 3) < pps_bin_start + pps_step);
      end
`endif

      // The bounded tasks check one property each, because the range of a loaded count rests on
      // the sequence invariants that only the induction asserts
`ifndef PLACE_HIT
`ifndef PLACE_INTERVAL_HIT
      // A running PPS count stays within its interval, so it never skips a boundary
      if (u_dut.pps_on_q && !u_dut.u_pps_countdown.hit_q) begin
        p_pps_left_range : assert (pps_left >= pps_step
                                   && pps_left < interval_wide(pps_interval_q));
      end

      // Between loads the PPS count follows the time
      if (pps_on_past_q && !pps_load_past_q) begin
        p_pps_follows : assert (pps_left == pps_expect);
      end

      // The phase countdown stays within one interval and hits within one increment
      if (u_dut.phase_on_q) begin
        p_phase_interval : assert (interval_in_range(u_dut.phase_interval_q)
                                   && u_dut.phase_interval_less_q == u_dut.phase_interval_q - 1'b1);
        if (u_dut.u_phase_countdown.hit_q) begin
          p_phase_hit_range : assert (phase_left >= 0 && phase_left < phase_step);
        end else begin
          p_phase_left_range : assert (phase_left >= phase_step
                                       && phase_left < interval_wide(u_dut.phase_interval_q));
        end
      end

      // The phase port stays below the interval and follows the time between loads
      if (phase_on_past_q[0]) begin
        p_phase_range : assert (ref_phase_ns < interval_past_q);
      end
      if (phase_on_past_q == 2'b11 && !time_load_past_q) begin
        p_phase_follows : assert ({ref_phase_ns, ref_phase_frac}
                                  == phase_expect[NsWidth+FracWidth-1:0]);
      end

`ifdef INDUCTION
      // The event operands carry the interval of the running counts
      if (u_dut.pps_on_q) p_pps_interval : assert (interval_in_range(pps_interval_q));
      if (!pps_load_past_q) begin
        p_pps_event : assert (pps_event_interval == interval_wide(pps_interval_q));
      end
      if (u_dut.phase_on_q && sequence_count != 6'd62 && sequence_count != 6'd63) begin
        p_phase_event : assert (phase_event_interval == interval_wide(u_dut.phase_interval_q));
      end
      if (sequence_count == 6'd63) begin
        p_pps_event_loaded : assert (pps_event_interval == interval_wide(u_dut.interval_q));
      end

      // The delayed addends stay below 8 ns
      for (int i = 0; i < 4; i++) assert (addend_past_q[i].ns < 4'd8);

      // The lead multiplier keeps its partial product below the largest lead
      p_scale_count : assert (u_dut.u_ser_lead.count_q <= 4'd9);
      if (u_dut.u_ser_lead.count_q <= 4'd8) begin
        p_scale_accum : assert (u_dut.u_ser_lead.accum_q
                                < (MultOne << (35 + u_dut.u_ser_lead.count_q)));
        p_scale_factor : assert (u_dut.u_ser_lead.multiplier_q
                                 < (9'd1 << (4'd8 - u_dut.u_ser_lead.count_q)));
      end else begin
        p_scale_accum_end : assert (u_dut.u_ser_lead.accum_q < (MultOne << 43));
        p_scale_factor_end : assert (u_dut.u_ser_lead.multiplier_q == '0);
      end
      p_scale_base : assert (u_dut.u_ser_lead.multiplicand_q
                             < (MultOne << (35 + u_dut.u_ser_lead.count_q)));
      p_scale_product : assert (u_dut.u_ser_lead.product_o < (MultOne << 43));

      // A sequence divides by the interval that it captured, and keeps every remainder in range
      if (sequence_count != '0) begin
        p_step_interval : assert (u_dut.u_step.interval_q == u_dut.interval_q);
      end
      if (sequence_count != '0 && u_dut.interval_ok) begin
        if (sequence_count > 6'd8 && sequence_count <= 6'd38) begin
          p_divisor : assert (u_dut.u_step.divisor_q
                              == (59'(u_dut.interval_q) << (6'd38 - sequence_count)));
          p_remainder_step : assert ({1'b0, u_dut.u_step.remainder_q}
                                     < {u_dut.u_step.divisor_q, 1'b0});
        end
        if (sequence_count >= 6'd39) begin
          p_remainder : assert (u_dut.u_step.remainder_q < u_dut.interval_q);
        end
        if (sequence_count >= 6'd40) p_lead : assert (u_dut.u_step.lead_q.ns <= 32'sd256);
        if (sequence_count >= 6'd41) begin
          p_phase_value : assert (count_flat(u_dut.u_step.phase_count_q.ns, 1'b0,
                                             u_dut.u_step.phase_count_q.frac) >= 0
                                  && count_flat(u_dut.u_step.phase_count_q.ns, 1'b0,
                                                u_dut.u_step.phase_count_q.frac)
                                  < interval_wide(u_dut.interval_q));
        end
        if (sequence_count >= 6'd44) begin
          p_pps_value : assert (count_flat(u_dut.u_step.x_count_q.ns, 1'b0,
                                           u_dut.u_step.x_count_q.frac) >= 0
                                && count_flat(u_dut.u_step.x_count_q.ns, 1'b0,
                                              u_dut.u_step.x_count_q.frac)
                                < interval_wide(u_dut.interval_q));
        end
      end
`endif
`endif
`endif

`ifdef PLACE_INTERVAL_HIT
      // The PPS count and the phase follow the time also after a load that hits at once under a
      // new interval
      if (pps_on_past_q && !pps_load_past_q) begin
        p_pps_follows_all : assert (pps_left == pps_expect);
      end
      if (phase_on_past_q == 2'b11 && !time_load_past_q) begin
        p_phase_follows_all : assert ({ref_phase_ns, ref_phase_frac}
                                      == phase_expect[NsWidth+FracWidth-1:0]);
      end
`endif
    end
  end
`endif

`ifdef REACH_PLACE
  // Remember when the counter last took a new addend
  addend_t addend_seen_q;
  logic addend_new;
  logic [2:0] addend_age_q;

  assign addend_new = u_dut.addend3_q != addend_seen_q && addend_seen_q.ns != '0;

  always_ff @(posedge clk_i) begin
    addend_seen_q <= u_dut.addend3_q;
    if (!rst_n) begin
      addend_age_q <= 3'd7;
    end else if (addend_new) begin
      addend_age_q <= '0;
    end else if (addend_age_q != 3'd7) begin
      addend_age_q <= addend_age_q + 3'd1;
    end
  end

  // Deliberately false, to show that a PPS hit falls in the cycle that the counter takes a new
  // addend or in one of the three after it, within the depth
  always_comb begin
    if (rst_n) assert (!(u_dut.x_hit && u_dut.pps_on_q && (addend_new || addend_age_q <= 3'd2)));
  end
`endif

  `undef JD_TBF_CHECK
  `undef JD_TBF_EXACT
  `undef JD_TBF_HOLD

endmodule
