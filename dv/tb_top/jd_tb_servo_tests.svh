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

    // Servo interrupt bits
    localparam int unsigned IrqRefLoss = 15;
    localparam int unsigned IrqGlitch = 16;
    localparam int unsigned IrqDoubled = 17;
    localparam int unsigned IrqMissing = 18;
    localparam int unsigned IrqOutside = 19;
    localparam int unsigned IrqLockLost = 21;
    localparam int unsigned IrqTsNew = 24;
    localparam int unsigned IrqRefReturn = 25;

    // Shift of the late edge, well outside the 100 ns acceptance window
    localparam real OutsideShiftBins = 2133.0;

    // Offset of the second edge, inside the acceptance window and past the front end's dead time
    localparam real DoubledOffsetBins = 256.0;

    // Pin position of the reference source in the current cycle
    function real ref_position();
      return real'(8 * longint'(env.cycle)) - real'(env.pps_ref.latency);
    endfunction

    // Pin position of the first reference edge after a position
    function real ref_next_edge(real position);
      real interval = env.pps_ref.interval_bins;
      return env.pps_ref.first_edge + interval * ($floor((position - env.pps_ref.first_edge) / interval) + 1.0);
    endfunction

    task ref_wait_until(real position);
      while (ref_position() < position) wait_cycles(1);
    endtask

    task wait_locked(string what);
      longint unsigned interval_cycles = longint'(real'(ref_interval_ns) / 1.875);
      reg_poll(RegStatus, 32'h1 << StatusLocked, 32'h1 << StatusLocked, 30 * interval_cycles, what);
      $display("[%0d] servo: locked (%s)", env.cycle, what);
    endtask

    // Shape the reference so that the next edge causes the event of a source
    task servo_irq_event(int unsigned source);
      real interval = env.pps_ref.interval_bins;
      real next_edge = ref_next_edge(ref_position());

      // Change the source only between pulses, where neither grid has its level high
      ref_wait_until(next_edge + 128.0);
      case (source)
        IrqTsNew: ;
        IrqGlitch: begin
          env.pps_ref.width_bins = 4;
          ref_wait_until(next_edge + interval + 1024.0);
          env.pps_ref.width_bins = 64;
        end
        IrqDoubled: begin
          env.pps_ref.first_edge -= interval - DoubledOffsetBins;
          ref_wait_until(next_edge + DoubledOffsetBins + 1024.0);
          env.pps_ref.first_edge += interval - DoubledOffsetBins;
        end
        IrqOutside: begin
          ref_wait_until(next_edge + 2.0 * OutsideShiftBins);
          env.pps_ref.first_edge += OutsideShiftBins;
          ref_wait_until(next_edge + interval + 3.0 * OutsideShiftBins);
          env.pps_ref.first_edge -= OutsideShiftBins;
        end
        IrqMissing: begin
          env.pps_ref.enabled = 0;
          ref_wait_until(next_edge + interval + 1024.0);
          env.pps_ref.enabled = 1;
        end

        // Drop five edges, then wait for the loop to lock again
        IrqRefLoss: begin
          env.pps_ref.enabled = 0;
          ref_wait_until(next_edge + 5.0 * interval + 1024.0);
          env.pps_ref.enabled = 1;
          $display("[%0d] servo: reference back after five intervals", env.cycle);
          wait_locked("relock after a reference loss");
        end
        default: check(0, $sformatf("no reference shape for IRQ bit %0d", source));
      endcase
    endtask

    // Raise a group of sources masked, enable and clear each one, and raise the group again with it enabled
    task irq_group(int unsigned sources[$], string names[$], int cause, longint unsigned budget);
      logic [31:0] mask = '0;
      logic [31:0] enable = '0;
      logic [31:0] status;
      string label = "";
      foreach (sources[i]) begin
        mask |= 32'h1 << sources[i];
        label = {label, i == 0 ? "" : " ", names[i]};
      end
      $display("[%0d] IRQ %s", env.cycle, label);

      // Start masked and clear
      reg_write(RegIrqEnable, 32'h0);
      reg_write(RegIrqStatus, mask);
      reg_read(RegIrqStatus, status);
      check((status & mask) == 0, $sformatf("%s set straight after a clear, IRQ_STATUS 0x%08h", label, status));

      // Raise the group while masked
      irq_event(cause);
      foreach (sources[i]) irq_poll(sources[i], budget, {names[i], " raised"});
      check_irq_level(32'h0, {label, " masked"});
      check(env.irq === 1'b0, {label, ": irq_o high with IRQ_ENABLE 0"});

      // Enable and clear each bit in turn, and keep it enabled
      foreach (sources[i]) begin
        logic [31:0] bit_mask = 32'h1 << sources[i];
        enable |= bit_mask;
        reg_write(RegIrqEnable, enable);
        check_irq_level(enable, {names[i], " enabled"});
        check(env.irq === 1'b1, {names[i], ": irq_o low with the source set and enabled"});
        reg_write(RegIrqStatus, bit_mask);
        reg_read(RegIrqStatus, status);
        check(!status[sources[i]], $sformatf("%s still set after W1C, IRQ_STATUS 0x%08h", names[i], status));
        check_irq_level(enable, {names[i], " cleared"});
        check(env.irq === 1'b0, {names[i], ": irq_o high after the clear"});
      end

      // Raise the group again, then enable each bit alone while every bit is still set
      irq_event(cause);
      foreach (sources[i]) irq_poll(sources[i], budget, {names[i], " raised again"});
      wait_cycles(8);
      check(env.irq === 1'b1, {label, ": irq_o low after the second event"});
      foreach (sources[i]) begin
        reg_write(RegIrqEnable, 32'h1 << sources[i]);
        check_irq_level(32'h1 << sources[i], {names[i], " enabled alone"});
        check(env.irq === 1'b1, {names[i], ": irq_o low with only this source enabled"});
      end

      // Mask the group and leave its bits set
      reg_write(RegIrqEnable, 32'h0);
      wait_cycles(8);
      check(env.irq === 1'b0, {label, ": irq_o high with every source masked"});
    endtask

    // Cause of a group, where a negative cause stands for an event that recurs by itself
    task irq_event(int cause);
      if (cause >= 0) servo_irq_event(cause);
    endtask

    // Interrupt protocol of every servo source at a 100 us interval
    task test_servo_irq();
      jd_pulse_cfg cfg = base_cfg();
      servo_regs_t regs;
      longint t0_sec, t0_ns;
      longint unsigned interval_cycles = longint'(real'(ref_interval_ns) / 1.875);
      logic [31:0] status;
      cfg.period_ns = 16000;

      // Bring the loop to lock with traces flowing, as in the lock test
      env.adc.source = jd_converter::SRC_ZERO;
      env.mem.add_region(40'(cfg.state_base), 16 * longint'(cfg.win_length));
      reset_block(8);
      write_latencies();
      servo_setup(regs);
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      reg_write(RegIrqEnable, 32'h0);
      reg_write(RegServoCtrl, 32'h1);
      env.pps_ref.interval_bins = real'(ref_interval_ns) / 0.234375;
      env.pps_ref.first_edge = real'(8 * (env.cycle + 2000)) + 0.37;
      env.pps_ref.enabled = 1;
      $display("[%0d] servo: loop on, interval %0d ns", env.cycle, ref_interval_ns);
      wait_locked("first lock");

      // Single edges, with the window sources while the loop is locked
      irq_group('{IrqTsNew}, '{"TS_NEW"}, IrqTsNew, 2 * interval_cycles);
      irq_group('{IrqDoubled}, '{"DOUBLED"}, IrqDoubled, 2 * interval_cycles);
      irq_group('{IrqOutside}, '{"OUTSIDE"}, IrqOutside, 2 * interval_cycles);
      reg_read(RegStatus, status);
      check(status[StatusLocked], "lock lost after the doubled and outside edges");
      irq_group('{IrqGlitch}, '{"GLITCH"}, IrqGlitch, 2 * interval_cycles);
      irq_group('{IrqMissing}, '{"MISSING"}, IrqMissing, 2 * interval_cycles);

      // Reference loss and return, one episode for each event of the group
      irq_group('{IrqRefLoss, IrqLockLost, IrqRefReturn, IrqLockGained},
                '{"REF_LOSS", "LOCK_LOST", "REF_RETURN", "LOCK_GAINED"}, IrqRefLoss, 2 * interval_cycles);
      drain();
    endtask
