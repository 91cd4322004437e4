// PPS servo tests at the top level

    localparam logic [11:0] RegGlitchMin = 12'h10C;
    localparam logic [11:0] RegAcceptWin = 12'h110;
    localparam logic [11:0] RegServoKp = 12'h114;
    localparam logic [11:0] RegServoKi = 12'h118;
    localparam logic [11:0] RegLockThresh = 12'h11C;
    localparam logic [11:0] RegLockCount = 12'h120;
    localparam logic [11:0] RegLossCount = 12'h124;
    localparam logic [11:0] RegServoShift = 12'h140;
    localparam logic [11:0] RegServoFreq = 12'h144;
    localparam int unsigned StatusLocked = 4;
    localparam int unsigned IrqLockGained = 20;

    jd_servo_model servo;
    int servo_edge;
    longint servo_steps_seen;

    // Servo counters and the model's event names, in register order
    localparam logic [11:0] ServoCounterRegs[8] = '{RegCntRefLoss, RegCntGlitch, RegCntDoubled, RegCntMissing,
                                                     RegCntOutside, RegCntLockGained, RegCntLockLost,
                                                     RegCntRefReturn};
    localparam string ServoCounterEvents[8] = '{"ref_loss", "glitch", "doubled", "missing", "outside",
                                                 "lock_gained", "lock_lost", "ref_return"};

    // Program the recommended loop settings at 1 ms, or the same loop gains scaled to 100 us
    task servo_setup(output servo_regs_t regs);
      regs = '0;
      if (ref_interval_ns == 1_000_000) begin
        regs.kp = 16'd26214;
        regs.ki = 16'd3277;
        regs.freq_gain = 16'hCCCD;
        regs.kp_shift = 5'd8;
        regs.ki_shift = 5'd8;
        regs.freq_shift = 5'd8;
      end else begin
        check(ref_interval_ns == 100_000, $sformatf("no loop settings for an interval of %0d ns", ref_interval_ns));
        regs.kp = 16'd16384;
        regs.ki = 16'd2048;
        regs.freq_gain = 16'd32768;
        regs.kp_shift = 5'd4;
        regs.ki_shift = 5'd4;
        regs.freq_shift = 5'd4;
      end
      regs.avg_log2 = 4'd4;
      regs.lock_thresh = 16'd256;
      regs.lock_count = 8'd8;
      regs.loss_count = 8'd3;
      regs.accept_win = 16'd100;
      regs.glitch_min = 8'd8;
      reg_write(RegServoKp, 32'(regs.kp));
      reg_write(RegServoKi, 32'(regs.ki));
      reg_write(RegServoShift, {12'h0, regs.avg_log2, 3'h0, regs.ki_shift, 3'h0, regs.kp_shift});
      reg_write(RegServoFreq, {11'h0, regs.freq_shift, regs.freq_gain});
      reg_write(RegLockThresh, 32'(regs.lock_thresh));
      reg_write(RegLockCount, 32'(regs.lock_count));
      reg_write(RegLossCount, 32'(regs.loss_count));
      reg_write(RegAcceptWin, 32'(regs.accept_win));
      reg_write(RegGlitchMin, 32'(regs.glitch_min));
    endtask

    // Pin bin of nominal reference edge k, as the environment's source places it
    function longint servo_edge_bin(int k);
      return longint'($ceil(env.pps_ref.first_edge + real'(k) * env.pps_ref.interval_bins));
    endfunction

    // Run the model over every edge and interval end up to a cycle, in cycle order
    function void servo_predict(longint upto);
      forever begin
        longint bin = servo_edge_bin(servo_edge);
        longint port = bin + longint'(des_latency);
        longint c = port >>> 3;
        longint arrival = c + 9;
        if (!env.pps_ref.enabled) arrival = -1;
        if (servo.next_end >= 0 && servo.next_end <= upto && (arrival < 0 || servo.next_end <= arrival)) begin
          servo.interval_end(servo.next_end);
        end else if (arrival >= 0 && arrival <= upto) begin
          servo.timestamp(arrival, servo.time_at(c) + jd_servo_model::tu_t'(bin - 8 * c) * (servo.addend >>> 3));
          servo_edge++;

          // Apply the model's own step where the time base takes it
          if (servo.steps.size() > servo_steps_seen) begin
            jd_servo_model::value_t s = servo.steps[servo.steps.size()-1];
            servo.apply_step(s.cycle + 64, jd_servo_model::tu_t'(s.value));
            servo_steps_seen = servo.steps.size();
          end
        end else begin
          break;
        end
      end
    endfunction

    // Header flags (locked in bit 0) of the model in a cycle, or -1 within a few cycles of a change
    function int servo_flags_at(longint cycle, int margin);
      int value = 0;
      foreach (servo.flags[i]) begin
        string name = servo.flags[i].name;
        if (servo.flags[i].cycle > cycle + margin) break;
        if (servo.flags[i].cycle >= cycle - margin) return -1;
        value = (name[0] == "1" ? 1 : 0) + (name[1] == "1" ? 2 : 0) + (name[2] == "1" ? 4 : 0);
      end
      return value;
    endfunction

    function int servo_events_before(string name, longint cycle);
      int count = 0;
      foreach (servo.events[i]) if (servo.events[i].name == name && servo.events[i].cycle < cycle) count++;
      return count;
    endfunction

    // Wait a number of cycles while the model follows
    task servo_wait(longint cycles);
      longint unsigned stop = env.cycle + cycles;
      while (env.cycle < stop) begin
        wait_cycles(2048);
        servo_predict(longint'(env.cycle));
      end
    endtask

    // Compare header flags of every trace and the servo counters with the model
    task servo_check(int unsigned first_trace, output int unsigned locked_traces);
      int checked = 0;
      locked_traces = 0;
      for (int i = int'(first_trace); i < env.sink.traces.size(); i++) begin
        jd_trace tr = env.sink.traces[i];
        longint launch_ns = longint'(tr.sec) * 1_000_000_000 + longint'(tr.ns);
        longint cycle = longint'(cycle_ref) + ((launch_ns <<< 32) - time_ref) / longint'(servo.addend);
        int expected;

        // Bring the cycle into the stepped time
        for (int s = 0; s < servo.seg_cycle.size(); s++)
          if (servo.seg_cycle[s] <= cycle) cycle = servo.seg_cycle[s] +
              longint'(((jd_servo_model::tu_t'(launch_ns) <<< 32) - servo.seg_time[s]) / servo.addend);
        expected = servo_flags_at(cycle, 16);
        if (tr.flags[2:0] == 3'b001) locked_traces++;
        if (expected < 0) continue;
        checked++;
        check(tr.flags[2:0] == 3'(expected), $sformatf("trace %0d launched near cycle %0d: flags %03b, expected %03b",
                                                         tr.pulse_index, cycle, tr.flags[2:0], 3'(expected)));
      end
      $display("[%0d] servo: header flags of %0d traces checked against the model, %0d locked", env.cycle, checked,
               locked_traces);
      check(checked > 0, "no trace header checked");

      // Counters against the model's events
      for (int i = 0; i < 8; i++) begin
        logic [31:0] value;
        reg_read(ServoCounterRegs[i], value);
        check(value == 32'(servo_events_before(ServoCounterEvents[i], longint'(env.cycle))),
              $sformatf("counter %s reads %0d, model %0d", ServoCounterEvents[i], value,
                        servo_events_before(ServoCounterEvents[i], longint'(env.cycle))));
      end
    endtask

    // Loop lock with traces flowing, header flags and servo counters against the model
    task test_servo_lock();
      bit with_loss = $test$plusargs("servo_loss");
      jd_pulse_cfg cfg = base_cfg();
      servo_regs_t regs;
      longint t0_sec, t0_ns;
      longint unsigned first_edge_cycle;
      longint unsigned lock_cycle = 0;
      int unsigned locked_traces;
      int unsigned first_trace;
      logic [31:0] status;
      real interval_bins = real'(ref_interval_ns) / 0.234375;
      cfg.period_ns = 16000;

      // Send zero converter codes because only the trace headers are checked, and the sample path runs faster
      env.adc.source = jd_converter::SRC_ZERO;
      env.mem.add_region(40'(cfg.state_base), 16 * longint'(cfg.win_length));
      reset_block(8);
      write_latencies();
      servo_setup(regs);
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      first_trace = env.sink.traces.size();

      // The plant has no DAC path here, so the reference keeps the nominal interval
      servo = new();
      servo.configure(regs, ref_interval_ns, jd_servo_model::tu_t'(64'h1_E000_0000));
      servo.calibrate(longint'(cycle_ref), jd_servo_model::tu_t'(time_ref));
      reg_write(RegServoCtrl, 32'h1);
      servo.activate(longint'(env.apb.done_cycle));
      env.pps_ref.interval_bins = interval_bins;
      env.pps_ref.first_edge = real'(8 * (env.cycle + 2000)) + 0.37;
      env.pps_ref.enabled = 1;
      first_edge_cycle = env.cycle + 2000;
      $display("[%0d] servo: loop on, first reference edge in cycle %0d, interval %0d ns", env.cycle,
               first_edge_cycle, ref_interval_ns);

      // Wait for lock, at most 30 intervals after the first edge
      for (int i = 0; i < 31 && lock_cycle == 0; i++) begin
        servo_wait(longint'(real'(ref_interval_ns) / 1.875));
        reg_read(RegStatus, status);
        if (status[StatusLocked]) lock_cycle = env.cycle;
        $display("[%0d] servo: %0d intervals, STATUS 0x%03h, %0d traces", env.cycle, i + 1, status,
                 env.sink.traces.size());
      end
      check(lock_cycle != 0, "STATUS.LOCKED not set within 30 reference intervals");
      foreach (servo.flags[i])
        if (servo.flags[i].name == "100" && lock_cycle != 0)
          $display("RESULT top-level lock %0.2f intervals after the first reference edge (target 30), model %0.2f",
                   real'(lock_cycle - first_edge_cycle) * 1.875 / real'(ref_interval_ns),
                   real'(servo.flags[i].cycle - longint'(first_edge_cycle)) * 1.875 / real'(ref_interval_ns));
      servo_wait(longint'(real'(ref_interval_ns) / 1.875) * 2);

      // Lose the reference for five intervals and bring it back
      if (with_loss) begin
        longint unsigned stop_at = env.cycle;
        $display("[%0d] servo: reference off for five intervals", env.cycle);
        servo_predict(longint'(env.cycle));
        env.pps_ref.enabled = 0;
        servo_wait(longint'(real'(ref_interval_ns) / 1.875) * 5);
        env.pps_ref.first_edge += interval_bins * real'($ceil((real'(8 * env.cycle) - env.pps_ref.first_edge) /
                                                              interval_bins));
        servo_edge = 0;
        env.pps_ref.enabled = 1;
        $display("[%0d] servo: reference back", env.cycle);
        servo_wait(longint'(real'(ref_interval_ns) / 1.875) * 18);
      end
      servo_predict(longint'(env.cycle));
      servo_check(first_trace, locked_traces);
      check(locked_traces > 0, "no trace header carries the locked flag");
      begin
        logic [31:0] irq_status;
        reg_read(RegIrqStatus, irq_status);
        check(irq_status[IrqLockGained], "LOCK_GAINED interrupt not set");
      end
      drain();
      foreach (servo.trace[i]) if (i < 40) $display("%s", servo.trace[i]);
    endtask
