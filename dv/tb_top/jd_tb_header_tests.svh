// Trace header tests

    // Pin position of the launch edge of grid point k, with no step between cycle c and the launch
    function longint grid_edge_position(longint k, jd_pulse_cfg cfg, longint c);
      jd_servo_model::tu_t grid = jd_servo_model::tu_t'(time_t0) +
          jd_servo_model::tu_t'(k) * (jd_servo_model::tu_t'(cfg.period_ns) <<< 32);
      return 8 * c + longint'((grid - servo.time_at(c)) * 8 / servo.addend);
    endfunction

    // Turn the loop off so that LOCKED falls a given number of cycles after the launch decision of the next
    // launch, check that launch's header flags against the model, then turn the loop on again and wait for lock.
    // The offsets straddle the decision cycle, so the header must show the flags of that cycle exactly.
    task test_servo_flag_edges();
      int offsets[] = '{-1, 0, 1};
      jd_pulse_cfg cfg = base_cfg();
      servo_regs_t regs;
      longint t0_sec, t0_ns;
      int unsigned first_trace, locked_traces;
      int unsigned seen_locked = 0, seen_unlocked = 0;
      env.adc.source = jd_converter::SRC_ZERO;
      env.mem.add_region(40'(cfg.state_base), 16 * longint'(cfg.win_length));
      reset_block(8);
      write_latencies();
      servo_setup(regs);
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      first_trace = env.sink.traces.size();

      // Start the model and the loop with the plant's first reference edge a little later
      servo = new();
      servo.configure(regs, ref_interval_ns, jd_servo_model::tu_t'(64'h1_E000_0000));
      servo.calibrate(longint'(cycle_ref), jd_servo_model::tu_t'(time_ref));
      reg_write(RegServoCtrl, 32'h1);
      servo.activate(longint'(env.apb.done_cycle));
      plant_start(real'(8 * (env.cycle + 2000)) + 0.37);

      foreach (offsets[n]) begin
        longint c, k, edge_pos, decision, setup;
        jd_servo_model::tu_t soon;
        logic [31:0] unused;
        bit err;
        jd_trace tr;
        bit found;
        wait_locked($sformatf("before the change %0d cycles after a launch decision", offsets[n]));
        servo_predict(longint'(env.cycle));
        check(servo.steps.size() == 0 || servo.steps[servo.steps.size()-1].cycle + 64 < longint'(env.cycle),
              "a servo step is pending while locked");

        // Place the next launch at least 1,000 cycles ahead from the grid and the model's time
        c = longint'(env.cycle);
        soon = servo.time_at(c + 1000) - jd_servo_model::tu_t'(time_t0);
        k = longint'(soon / (jd_servo_model::tu_t'(cfg.period_ns) <<< 32)) + 1;
        edge_pos = grid_edge_position(k, cfg, c);
        decision = ((edge_pos - longint'(ser_latency)) >>> 3) - LaunchDecisionLead;

        // Clear LOOP_EN so that the servo reads it inactive in cycle setup + 2 and drops the flags a cycle later
        setup = decision + longint'(offsets[n]) - 3;
        apb_at(1, RegServoCtrl, 32'h0, setup, unused, err);
        check(!err, "SERVO_CTRL write answered PSLVERR");
        servo_predict(longint'(env.apb.done_cycle) - 1);
        servo.deactivate(longint'(env.apb.done_cycle));

        // Find the launch at the pin and its trace
        while (longint'(env.cycle) < (edge_pos >>> 3) + 4000) wait_cycles(64);
        found = 0;
        foreach (env.launch_pin.rises[i]) if (env.launch_pin.rises[i] == edge_pos) found = 1;
        check(found, $sformatf("no launch edge at the predicted pin position %0d", edge_pos));
        tr = null;
        foreach (env.sink.traces[i]) if (env.sink.traces[i].pulse_index == 48'(k)) tr = env.sink.traces[i];
        if (tr == null) begin
          check(0, $sformatf("no trace of grid point %0d", k));
        end else begin
          int expected = servo_flags_at(decision);
          if (tr.flags[0]) seen_locked++;
          else seen_unlocked++;
          check(tr.flags[2:0] == 3'(expected), $sformatf("trace %0d: flags %03b, model %03b", k, tr.flags[2:0],
                                                       3'(expected)));
          $display("[%0d] header: LOCKED falls %0d cycles after the launch decision of grid point %0d, flags %03b, model %03b",
                   env.cycle, offsets[n], k, tr.flags[2:0], 3'(expected));
        end

        // Turn the loop on again for the next offset
        reg_write(RegServoCtrl, 32'h1);
        servo_predict(longint'(env.apb.done_cycle) - 1);
        servo.activate(longint'(env.apb.done_cycle));
      end

      // Every header of the run against the model
      wait_locked("after the last change");
      servo_predict(longint'(env.cycle));
      servo_check(first_trace, locked_traces);
      check(seen_locked > 0 && seen_unlocked > 0,
            $sformatf("%0d locked and %0d unlocked headers next to the change, expected both", seen_locked,
                      seen_unlocked));
      reg_write(RegServoCtrl, 32'h0);
      servo_predict(longint'(env.apb.done_cycle) - 1);
      servo.deactivate(longint'(env.apb.done_cycle));
      servo_wait(DacFrameWait);
      plant_check_dac();
      drain();
    endtask
