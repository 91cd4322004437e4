// Servo bench cases of the acquisition states

    // Wait until the model reaches a state, at most a number of intervals
    task wait_model_state(jd_servo_model::state_e target, int budget, output bit reached);
      longint limit = bus.cycle + longint'(budget) * longint'(real'(ref_interval_ns) / 1.875);
      while (model.state != target && bus.cycle < limit) wait_cycles(100);
      reached = model.state == target;
      check(reached, $sformatf("model did not reach %s within %0d intervals", target.name(), budget));
      if (reached) $display("[%0d] model in %s", bus.cycle, target.name());
    endtask

    // Events of one name seen from a cycle on
    function int events_from(string name, longint cycle);
      int count = 0;
      foreach (seen_events[i]) if (seen_events[i].name == name && seen_events[i].cycle >= cycle) count++;
      return count;
    endfunction

    // Cycle of the first event of one name, or -1
    function longint first_event(string name);
      foreach (seen_events[i]) if (seen_events[i].name == name) return seen_events[i].cycle;
      return -1;
    endfunction

    // Count the flag changes to one value
    function int flag_changes(string value);
      int count = 0;
      foreach (seen_flags[i]) if (seen_flags[i].name == value) count++;
      return count;
    endfunction

    // Drop nominal edges first to last, which the plant must not have generated yet
    function void drop_edges(int first, int last);
      check(first >= plant.ref_pps.next_index, $sformatf("edge %0d is already generated", first));
      plant.ref_pps.lost_from = first;
      plant.ref_pps.lost_to = last;
      $display("[%0d] reference edges %0d to %0d dropped", bus.cycle, first, last);
    endfunction

    // Check the word sent on entry to holdover, which is the frame after the last one before the loss
    function void check_held_word(int frames_before, int unsigned expected, string what);
      check(plant.dac_words.size() > frames_before,
            $sformatf("no DAC frame after the reference loss (%0d frames)", plant.dac_words.size()));
      if (plant.dac_words.size() <= frames_before) return;
      $display("[%0d] held word 0x%05h, %s 0x%05h", bus.cycle, plant.dac_words[frames_before], what, expected);
      check(plant.dac_words[frames_before] == 20'(expected),
            $sformatf("held word 0x%05h, expected %s 0x%05h", plant.dac_words[frames_before], what, expected));
    endfunction

    // Check a loss of the reference: LOSS_COUNT missing intervals from a cycle, then one loss with its flags
    task check_loss(longint from_cycle);
      longint loss_cycle = first_event("ref_loss");
      int loss_count = bus.servo_regs.loss_count > 0 ? int'(bus.servo_regs.loss_count) : 1;
      expect_events("ref_loss", 1);
      check(loss_cycle >= from_cycle, $sformatf("reference loss in cycle %0d, before the edges were dropped in %0d",
                                                loss_cycle, from_cycle));
      check(events_from("missing", from_cycle) == loss_count,
            $sformatf("%0d missing intervals from cycle %0d, expected LOSS_COUNT %0d",
                      events_from("missing", from_cycle), from_cycle, loss_count));
      foreach (seen_events[i])
        if (seen_events[i].name == "missing" && seen_events[i].cycle > loss_cycle)
          check(0, $sformatf("missing interval in cycle %0d after the loss in cycle %0d", seen_events[i].cycle,
                             loss_cycle));
      check(flag_changes("011") == 1, $sformatf("HOLDOVER and REF_LOST set together %0d times, expected once",
                                                flag_changes("011")));
      expect_events("ref_return", 1);
    endtask

    // Loop on with no reference at all: the intervals of ACQ_WAIT are missing, the reference is lost at
    // LOSS_COUNT of them and the DAC holds the word the loop started from, then the returned reference locks
    task test_cold_loss();
      bit ok;
      int lost = 6;
      int unsigned start_word = 20'h7F800;
      longint enable_cycle;
      drop_edges(0, lost - 1);
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      dac_write(start_word);
      wait_cycles(400);
      check(plant.dac_words.size() == 1, "software DAC word not received");
      enable_cycle = bus.cycle;
      loop_enable(1);
      $display("[%0d] loop on from DAC word 0x%05h, reference back at edge %0d", bus.cycle, start_word, lost);
      wait_model_state(jd_servo_model::HOLDOVER, 5, ok);
      wait_cycles(400);
      check(bus.servo_status.holdover && bus.servo_status.ref_lost && !bus.servo_status.locked,
            "HOLDOVER and REF_LOST not set after LOSS_COUNT intervals without a reference");
      check_held_word(1, start_word, "the word the loop started from");
      check(bus.servo_status.dac_avg == 20'(start_word),
            $sformatf("DAC_AVG 0x%05h in holdover, expected 0x%05h", bus.servo_status.dac_avg, start_word));
      wait_lock(1, 40, ok);
      wait_intervals(2, "locked");
      check_loss(enable_cycle);
      check(servo_steps.size() == 1, $sformatf("%0d servo steps, expected one", servo_steps.size()));
    endtask

    // Loss between the two acquisition edges: ACQ_FIRST is reached and no edge follows
    task test_first_loss();
      bit ok;
      int f;
      int unsigned start_word = 20'h80800;
      longint drop_cycle;
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      dac_write(start_word);
      wait_cycles(400);
      loop_enable(1);
      wait_model_state(jd_servo_model::ACQ_FIRST, 3, ok);
      if (!ok) return;

      // The first edge's pulse is still high, so the plant has not drawn the next edge yet
      f = edges_by(bus.cycle) - 1;
      drop_cycle = bus.cycle;
      drop_edges(f + 1, f + 5);
      wait_model_state(jd_servo_model::HOLDOVER, 5, ok);
      wait_cycles(400);
      check(bus.servo_status.holdover && bus.servo_status.ref_lost, "HOLDOVER and REF_LOST not set after the loss");
      check_held_word(1, start_word, "the word the loop started from");
      wait_lock(1, 40, ok);
      wait_intervals(2, "locked");
      check_loss(drop_cycle);
      check(servo_steps.size() == 1, $sformatf("%0d servo steps, expected one", servo_steps.size()));
    endtask

    // Loss from TRACK before the loop has locked
    task test_track_loss();
      bit ok;
      int k;
      longint drop_cycle;
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      loop_enable(1);
      wait_model_state(jd_servo_model::TRACK, 6, ok);
      if (!ok) return;
      wait_intervals(2, "tracking");
      check(model.state == jd_servo_model::TRACK && lock_cycles.size() == 0, "not tracking unlocked before the loss");
      k = future_edge(1);
      drop_cycle = bus.cycle;
      drop_edges(k, k + 4);
      wait_model_state(jd_servo_model::HOLDOVER, 6, ok);
      check(lock_cycles.size() == 0, "locked before the reference loss");
      wait_cycles(400);
      check(plant.dac_words.size() > 0 && longint'(plant.dac_words[plant.dac_words.size()-1]) == model.avg >>> 16,
            $sformatf("DAC holds 0x%05h in holdover, expected floor(avg / 2^16) = 0x%05h", plant.vcxo.dac,
                      model.avg >>> 16));
      check(bus.servo_status.holdover && bus.servo_status.ref_lost, "HOLDOVER and REF_LOST not set after the loss");
      wait_lock(1, 40, ok);
      wait_intervals(2, "locked");
      check_loss(drop_cycle);
      check(servo_steps.size() == 2, $sformatf("%0d servo steps, expected two", servo_steps.size()));
    endtask

    // Loop off in ACQ_FIRST and in STEP, then on again to lock
    task test_off_acquiring();
      bit ok;
      int frames;
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();

      // Off after the first edge
      loop_enable(1);
      wait_model_state(jd_servo_model::ACQ_FIRST, 3, ok);
      if (!ok) return;
      wait_cycles(200);
      loop_enable(0);
      wait_intervals(2, "loop off after the first edge");
      check(plant.dac_words.size() == 0 && servo_steps.size() == 0, "DAC frame or step after the first edge");
      check(!bus.servo_status.locked && !bus.servo_status.holdover && !bus.servo_status.ref_lost,
            "flags not clear with the loop off");

      // Off in STEP, while the frame of the frequency correction is still being sent
      loop_enable(1);
      wait_model_state(jd_servo_model::STEP, 4, ok);
      if (!ok) return;
      wait_until_cycle(model.step_cycle + 100);
      check(model.state == jd_servo_model::STEP && bus.servo_status.dac_busy, "not in STEP with a frame in flight");
      frames = plant.dac_words.size();
      loop_enable(0);
      wait_intervals(2, "loop off in the step");
      check(frames == 0 && plant.dac_words.size() == 1,
            $sformatf("%0d frames before and %0d after the loop went off in STEP, expected the one in flight only",
                      frames, plant.dac_words.size()));
      check(servo_steps.size() == 1 && applied_step_cycles.size() == 1, "acquisition step not made once");
      expect_events("lock_lost", 0);

      // On again from the word of the frequency correction
      loop_enable(1);
      wait_lock(1, 40, ok);
      wait_intervals(2, "locked");
      check(servo_steps.size() == 2, $sformatf("%0d servo steps, expected two", servo_steps.size()));
      expect_events("ref_loss", 0);
    endtask

    // A reference jump out of the error range while locked, with a window that lets the edge be used
    task test_locked_range();
      bit ok;
      bit saturated = 0;
      int log_before;
      real jump_ns = 35_000.0;
      start_locked(ok);
      if (!ok) return;

      // The edge must be in the window and out of range, which needs ACCEPT_WIN above 32,768 ns
      check(longint'(bus.servo_regs.accept_win) * 65536 > longint'(jump_ns * 65536.0) &&
            jump_ns * 65536.0 > 2147483647.0,
            $sformatf("ACCEPT_WIN %0d ns does not hold a jump of %0.0f ns out of range", bus.servo_regs.accept_win,
                      jump_ns));
      wait_intervals(3, "locked");
      log_before = phase_log.size();
      plant.ref_pps.phase_ns += jump_ns;
      $display("[%0d] reference phase moved by %0.0f ns from edge %0d on", bus.cycle, jump_ns,
               plant.ref_pps.next_index);
      wait_lock(2, 40, ok);
      wait_intervals(2, "locked again");
      for (int i = log_before; i < phase_log.size(); i++) if (phase_log[i].value == 64'sd2147483647) saturated = 1;
      check(saturated, "PHASE_ERR never read 2^31 - 1 for the out-of-range edge");
      check(model.range_errors == 1, $sformatf("model saw %0d out-of-range errors, expected one", model.range_errors));
      expect_events("outside", 0);
      expect_events("lock_lost", 1);
      check(unlock_cycles.size() == 1, $sformatf("lock lost %0d times, expected once", unlock_cycles.size()));
      check(servo_steps.size() == 2, $sformatf("%0d servo steps, expected two", servo_steps.size()));
    endtask

    // Events of one name seen in one cycle
    function int events_at(string name, longint cycle);
      int count = 0;
      foreach (seen_events[i]) if (seen_events[i].name == name && seen_events[i].cycle == cycle) count++;
      return count;
    endfunction

    // A timestamp that arrives in the cycle of the interval end completing a loss from LOCKED belongs to the next
    // interval: the loss and the return are decided together, and the edge starts the acquisition
    task test_loss_at_end();
      bit ok;
      int k;
      int m;
      int loss_count;
      int frames_before;
      int unsigned held_word;
      jd_servo_model::tu_t ts;
      longint arrival;
      longint loss_end;
      longint port_end;
      longint return_arrival;
      longint pair_arrival;
      longint next_end;
      longint drop_cycle;
      longint b;
      longint c;
      real shift_ns;
      check(addend_frac == 0 && walk_ppb == 0.0, "the loss case needs a whole ns addend and no walk");
      if (failures > 0) return;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(3, "locked");

      // Drop the edges of LOSS_COUNT - 1 intervals after edge k - 1
      loss_count = bus.servo_regs.loss_count > 0 ? int'(bus.servo_regs.loss_count) : 1;
      k = future_edge(1);
      m = k + loss_count - 1;
      drop_cycle = bus.cycle;
      for (int i = k; i < m; i++) plant.ref_pps.skip[i] = 1;
      wait_settled(k - 1);
      check(plant.ref_pps.next_index == k, $sformatf("edge %0d already generated", k));
      check(bus.servo_status.locked && model.state == jd_servo_model::LOCKED, "not locked before the loss");
      frames_before = plant.dac_words.size();
      held_word = bus.servo_status.dac_avg;
      $display("[%0d] last loop word 0x%05h, DAC_AVG 0x%05h", bus.cycle,
               frames_before > 0 ? plant.dac_words[frames_before-1] : 20'h0, held_word);

      // Move the reference from edge m on so that edge m arrives in the cycle of the interval end after its boundary
      predict_edge(m, ts, arrival);
      loss_end = model.find_end(arrival);
      c = loss_end - 9;
      b = 8 * c - longint'(des_latency) + 3;
      shift_ns = plant.vcxo.true_at(real'(b) - 0.5) - plant.ref_pps.nominal(m);
      plant.ref_pps.phase_ns += shift_ns;
      ref_phase_ns = plant.ref_pps.phase_ns;
      check(longint'($ceil(plant.vcxo.pos_at(plant.ref_pps.nominal(m)))) == b, "edge not placed in its bin");
      predict_edge(m, ts, arrival);
      $display("[%0d] edges %0d to %0d dropped, reference moved by %0.3f ns so that edge %0d arrives in cycle %0d",
               bus.cycle, k, m - 1, shift_ns, m, arrival);
      check(arrival == loss_end, $sformatf("edge %0d predicted in cycle %0d, interval end in cycle %0d", m, arrival,
                                           loss_end));

      // Arrival against the interval end seen on the servo's phase input
      wait_until_cycle(loss_end + 40);
      return_arrival = ts_cycles.size() > 0 ? ts_cycles[ts_cycles.size()-1] : -1;
      port_end = -1;
      foreach (port_ends[i]) if (port_ends[i] <= loss_end + 40) port_end = port_ends[i];
      $display("[%0d] timestamp of edge %0d arrived in cycle %0d, interval end on ref_phase_ns in cycle %0d",
               bus.cycle, m, return_arrival, port_end);
      check(return_arrival == loss_end && port_end == loss_end,
            $sformatf("timestamp in cycle %0d, interval end in cycle %0d, both expected in cycle %0d", return_arrival,
                      port_end, loss_end));

      // One decision: the last missing interval, the loss, the return and the lock lost
      foreach (seen_events[i])
        if (seen_events[i].cycle >= drop_cycle)
          $display("[%0d] event %s in cycle %0d", bus.cycle, seen_events[i].name, seen_events[i].cycle);
      check(events_at("missing", loss_end + 4) == 1 && events_at("ref_loss", loss_end + 4) == 1 &&
            events_at("ref_return", loss_end + 4) == 1 && events_at("lock_lost", loss_end + 4) == 1,
            $sformatf("in cycle %0d: %0d missing, %0d ref_loss, %0d ref_return, %0d lock_lost, expected one each",
                      loss_end + 4, events_at("missing", loss_end + 4), events_at("ref_loss", loss_end + 4),
                      events_at("ref_return", loss_end + 4), events_at("lock_lost", loss_end + 4)));
      check(events_from("missing", drop_cycle) == loss_count,
            $sformatf("%0d missing intervals from the drop, expected LOSS_COUNT %0d",
                      events_from("missing", drop_cycle), loss_count));
      check(seen_flags.size() > 0 && seen_flags[seen_flags.size()-1].cycle == loss_end + 4 &&
            seen_flags[seen_flags.size()-1].name == "010",
            $sformatf("last flag change %s in cycle %0d, expected HOLDOVER alone in cycle %0d",
                      seen_flags.size() > 0 ? seen_flags[seen_flags.size()-1].name : "none",
                      seen_flags.size() > 0 ? seen_flags[seen_flags.size()-1].cycle : -1, loss_end + 4));
      check(flag_changes("011") == 0 && flag_changes("001") == 0 && flag_changes("111") == 0 &&
            flag_changes("101") == 0, "REF_LOST was set");
      check(!bus.servo_status.locked && bus.servo_status.holdover && !bus.servo_status.ref_lost,
            $sformatf("LOCKED %0d, HOLDOVER %0d, REF_LOST %0d after the decision, expected 0, 1 and 0",
                      bus.servo_status.locked, bus.servo_status.holdover, bus.servo_status.ref_lost));
      check(model.state == jd_servo_model::ACQ_FIRST, $sformatf("model in %s, expected ACQ_FIRST", model.state.name()));

      // The averaged word goes to the DAC from E + 5
      wait_until_cycle(loss_end + 400);
      check(plant.dac_words.size() == frames_before + 1,
            $sformatf("%0d DAC frames after the loss, expected the held word", plant.dac_words.size() - frames_before));
      if (plant.dac_words.size() > frames_before) begin
        $display("[%0d] held word 0x%05h started in cycle %0d, DAC_AVG before the loss 0x%05h", bus.cycle,
                 plant.dac_words[frames_before], plant.dac_starts[frames_before] - 1, held_word);
        check(plant.dac_words[frames_before] == 20'(held_word) && plant.dac_starts[frames_before] - 1 == loss_end + 5,
              $sformatf("held word 0x%05h started in cycle %0d, expected 0x%05h in cycle %0d",
                        plant.dac_words[frames_before], plant.dac_starts[frames_before] - 1, held_word, loss_end + 5));
      end

      // The first timestamp of the next interval completes the pair with the returned edge as the first one
      wait_lock(2, 40, ok);
      next_end = -1;
      foreach (port_ends[i]) if (port_ends[i] > loss_end && next_end < 0) next_end = port_ends[i];
      pair_arrival = -1;
      foreach (ts_cycles[i]) if (ts_cycles[i] >= next_end && pair_arrival < 0) pair_arrival = ts_cycles[i];
      $display("[%0d] next interval end in cycle %0d, second acquisition edge arrived in cycle %0d", bus.cycle,
               next_end, pair_arrival);
      check(servo_step_cycles.size() == 2 && servo_step_cycles[1] == pair_arrival + 4,
            $sformatf("%0d servo steps, the second in cycle %0d, expected in cycle %0d", servo_step_cycles.size(),
                      servo_step_cycles.size() > 1 ? servo_step_cycles[1] : -1, pair_arrival + 4));
      expect_events("ref_loss", 1);
      expect_events("ref_return", 1);
      expect_events("lock_lost", 1);
      expect_events("lock_gained", 2);
    endtask
