// Servo bench corner cases

    // Wait to the falling edge of a cycle, so that a value driven then is sampled in that cycle
    task wait_until_cycle(longint target);
      if (target - bus.cycle > 8) wait_cycles(target - bus.cycle - 4);
      while (bus.cycle < target) @(negedge bus.clk);
    endtask

    // Drive a software step request for exactly cycle r
    task software_step(longint r, jd_servo_model::tu_t delta);
      wait_until_cycle(r);
      check(bus.cycle == r, $sformatf("software step driven in cycle %0d, wanted %0d", bus.cycle, r));
      bus.sw_step = make_step(delta);
      @(negedge bus.clk);
      bus.sw_step = '0;
    endtask

    // Send a software DAC word with DAC_MANUAL already set
    task dac_write_again(logic [DacWidth-1:0] word);
      @(negedge bus.clk);
      bus.servo_regs.dac_word = word;
      bus.servo_regs.dac_write = 1'b1;
      if (model_on) model.software_write(bus.cycle, word);
      @(negedge bus.clk);
      bus.servo_regs.dac_write = 1'b0;
    endtask

    // Frames that a DAC write started, from the decoder
    function string frame_list();
      string text = "";
      foreach (plant.dac_words[i]) text = {text, $sformatf(" 0x%05h@%0d", plant.dac_words[i], plant.dac_starts[i])};
      return text;
    endfunction

    // DAC words written behind a busy frame: software words ignored, loop words waiting and replaced, and a
    // waiting word dropped when the loop is turned off
    task test_dac_busy();
      longint frame_cycles;
      int frames;
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      frame_cycles = 50 * (longint'(bus.servo_regs.dac_div) + 1);
      $display("[%0d] DAC_DIV %0d, a frame lasts %0d cycles against an interval of %0d", bus.cycle,
               bus.servo_regs.dac_div, frame_cycles, longint'(real'(ref_interval_ns) / 1.875));
      check(frame_cycles > longint'(real'(ref_interval_ns) / 1.875), "frames must be longer than an interval here");

      // Software words: the second one meets a busy frame and is ignored
      dac_write(20'h81000);
      wait_cycles(frame_cycles / 3);
      dac_write_again(20'h82000);
      wait_cycles(frame_cycles);
      dac_write_again(20'h7F000);
      wait_cycles(frame_cycles + 20);
      check(plant.dac_words.size() == 2 && plant.dac_words[0] == 20'h81000 && plant.dac_words[1] == 20'h7F000,
            $sformatf("software frames%s, expected 0x81000 and 0x7F000 only", frame_list()));

      // Loop words arrive faster than frames finish
      loop_enable(1);
      wait_intervals(14, "loop behind the DAC");
      model.resolve_dac(bus.cycle);
      $display("[%0d] model: %0d loop words delayed, %0d replaced while waiting", bus.cycle, model.dac_delayed,
               model.dac_replaced);
      check(model.dac_delayed > 0 && model.dac_replaced > 0, "no loop word waited and was replaced");

      // Turn the loop off while a word waits
      for (int i = 0; i < 40 && !(model.dac_waiting && model.dac_free > bus.cycle + 20); i++) begin
        wait_cycles(500);
        model.resolve_dac(bus.cycle);
      end
      check(model.dac_waiting, "no loop word waiting to turn the loop off on");
      loop_enable(0);
      check(model.dac_dropped > 0, "model dropped no loop word at loop off");
      frames = plant.dac_words.size();
      wait_cycles(3 * frame_cycles);
      check(plant.dac_words.size() <= frames + 1,
            $sformatf("%0d frames after the loop went off, expected at most the one in flight",
                      plant.dac_words.size() - frames));
    endtask

    // LOCK_COUNT or LOSS_COUNT at 0 act as 1, and LOCK_THRESH 0 never passes
    task test_zero_settings();
      bit ok;
      int k;
      int thresh;
      if ($value$plusargs("lock_thresh=%d", thresh) && thresh == 0) begin
        reset_block(8);
        set_loop_regs();
        wait_cycles(100);
        calibrate_model();
        loop_enable(1);
        wait_intervals(24, "threshold 0");
        check(servo_steps.size() == 1, $sformatf("%0d acquisition steps, expected one", servo_steps.size()));
        check(lock_cycles.size() == 0 && events("lock_gained") == 0,
              $sformatf("locked %0d times with LOCK_THRESH 0", lock_cycles.size()));
        k = future_edge(1);
        plant.ref_pps.skip[k] = 1;
        $display("[%0d] dropping reference edge %0d while tracking", bus.cycle, k);
        wait_edge(k + 2);
        expect_missing(1);
        check(lock_cycles.size() == 0, "locked with LOCK_THRESH 0");
        return;
      end

      // Lock after one interval under the threshold, holdover after one missing interval
      start_locked(ok);
      if (!ok) return;
      wait_intervals(3, "locked");
      k = future_edge(1);
      plant.ref_pps.skip[k] = 1;
      $display("[%0d] dropping reference edge %0d with LOSS_COUNT %0d", bus.cycle, k, bus.servo_regs.loss_count);
      wait_edge(k + 1);
      expect_missing(1);
      expect_events("ref_loss", bus.servo_regs.loss_count <= 1 ? 1 : 0);
      if (bus.servo_regs.loss_count <= 1) begin
        wait_lock(2, 30, ok);
        expect_events("ref_return", 1);
      end
    endtask

    // Reference loss with AVG_LOG2 at its ends: the held word is the last loop word at 0, and barely moves
    // from the frequency correction at 15
    task test_avg_ends();
      bit ok;
      int k;
      int frames_before;
      int unsigned last_word;
      int unsigned first_word;
      int unsigned held_word;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(6, "locked");
      k = future_edge(1);
      plant.ref_pps.lost_from = k;
      plant.ref_pps.lost_to = k + 4;
      wait_edge(k - 1);
      wait_cycles(2000);
      frames_before = plant.dac_words.size();
      check(frames_before >= 2, "no loop words before the loss");
      if (frames_before < 2) return;
      last_word = plant.dac_words[frames_before-1];
      first_word = plant.dac_words[0];
      $display("[%0d] reference lost from edge %0d, AVG_LOG2 %0d, last loop word 0x%05h", bus.cycle, k,
               bus.servo_regs.avg_log2, last_word);
      wait_intervals(int'(bus.servo_regs.loss_count) + 1, "losing");
      expect_events("ref_loss", 1);
      check(plant.dac_words.size() == frames_before + 1, $sformatf("%0d frames at the loss, expected the held word",
                                                          plant.dac_words.size() - frames_before));
      if (plant.dac_words.size() != frames_before + 1) return;
      held_word = plant.dac_words[frames_before];
      $display("[%0d] held word 0x%05h, DAC_AVG 0x%05h, frequency correction word 0x%05h", bus.cycle, held_word,
               bus.servo_status.dac_avg, first_word);
      check(bus.servo_status.dac_avg == held_word, "DAC_AVG differs from the held word");
      if (bus.servo_regs.avg_log2 == 0)
        check(held_word == last_word, $sformatf("held word 0x%05h, last loop word 0x%05h", held_word, last_word));
      // At 15 each update moves the average by at most 2^-15 of the word's distance, plus one for rounding
      if (bus.servo_regs.avg_log2 == 15) begin
        longint bound = 1;
        for (int i = 1; i < frames_before; i++) begin
          longint distance = longint'(plant.dac_words[i]) - longint'(first_word);
          if (distance < 0) distance = -distance;
          bound += distance / 32768 + 1;
        end
        check(longint'(held_word) >= longint'(first_word) - bound && longint'(held_word) <= longint'(first_word) + bound,
              $sformatf("held word 0x%05h, frequency correction word 0x%05h, bound %0d", held_word, first_word, bound));
      end
      wait_lock(2, 30, ok);
    endtask

    // Error of a timestamp from the pin bin of an edge, with the model's time
    function jd_servo_model::tu_t bin_error(longint b);
      longint c = (b + longint'(des_latency)) >>> 3;
      return model.error_tu(model.time_at(c) + jd_servo_model::tu_t'(b - 8 * c) * (model.addend >>> 3));
    endfunction

    // Move nominal edge k so that its timestamp has an exact error, on whole bins and an unchanging tuning
    task place_edge_error(int k, jd_servo_model::tu_t target);
      jd_servo_model::tu_t bin = model.addend >>> 3;
      longint b = longint'($ceil(plant.vcxo.pos_at(plant.ref_pps.nominal(k))));
      jd_servo_model::tu_t error_now = bin_error(b);
      check((target - error_now) % bin == 0, "error step is not a whole number of bins");
      b += longint'((target - error_now) / bin);
      plant.ref_pps.move_ns[k] = plant.vcxo.true_at(real'(b) - 0.5) - plant.ref_pps.nominal(k);
      check(bin_error(b) == target, $sformatf("edge %0d placed at error %0d tu, wanted %0d", k, bin_error(b), target));
      $display("[%0d] edge %0d moved by %0.3f ns to error %0d (2^-16 ns)", bus.cycle, k, plant.ref_pps.move_ns[k],
               longint'(target >>> 16));
    endtask

    // Wait until the timestamp of nominal edge k has arrived and the DAC word of its update is in
    task wait_settled(int k);
      int seen = ts_values.size();
      while (edges_by(bus.cycle) <= k) wait_cycles(200);
      while (ts_values.size() == seen) wait_cycles(20);
      wait_cycles(400);
    endtask

    // Edges exactly on the acceptance window's limits and one bin beyond them, while locked
    task test_accept_edges();
      bit ok;
      int k;
      jd_servo_model::tu_t bin;
      jd_servo_model::tu_t limit;
      jd_servo_model::tu_t targets[4];
      bit on_limit[4] = '{1, 1, 0, 0};
      check(addend_frac == 0 && offset_ppm == 0.0 && walk_ppb == 0.0,
            "the window case needs a whole ns addend, no offset and no walk");
      if (failures > 0) return;
      start_locked(ok);
      if (!ok) return;
      bin = model.addend >>> 3;
      limit = jd_servo_model::tu_t'(bus.servo_regs.accept_win) <<< 32;
      targets = '{limit, -limit, limit + bin, -limit - bin};
      check(256 * longint'(bus.servo_regs.lock_thresh) > longint'(limit >>> 16),
            "the threshold must pass an edge on the window limit");
      foreach (targets[i]) begin
        int outside_before = events("outside");
        int unlock_before = unlock_cycles.size();
        int log_before;
        wait_intervals(6, "locked");
        check(bus.servo_status.locked, "not locked before a window edge");
        k = future_edge(1);
        wait_settled(k - 1);
        log_before = phase_log.size();
        place_edge_error(k, targets[i]);
        wait_settled(k);
        wait_cycles(100);
        if (on_limit[i]) begin
          check(events("outside") == outside_before, $sformatf("edge on the window limit %0d counted outside",
                                                               longint'(targets[i] >>> 16)));
          check(phase_log.size() > log_before && phase_log[log_before].value == longint'(targets[i] >>> 16),
                $sformatf("edge on the window limit not used with PHASE_ERR %0d", longint'(targets[i] >>> 16)));
          check(unlock_cycles.size() == unlock_before, "lock lost on an edge inside the window");
        end else begin
          check(events("outside") == outside_before + 1, $sformatf("edge one bin beyond the limit (%0d) not outside",
                                                                   longint'(targets[i] >>> 16)));
          check(phase_log.size() == log_before, "edge outside the window used by the loop");
        end
      end
      wait_intervals(3, "locked");
    endtask

    // A timestamp that arrives in the cycle of an interval end belongs to the next interval, one that arrives
    // a cycle earlier to the interval that ends
    task test_edge_at_end();
      int end_offset;
      longint interval = ref_interval_ns;
      longint start_ns;
      longint phase;
      longint e_first;
      longint e_end;
      longint b;
      longint c;
      int h;
      jd_servo_model::tu_t ts;
      longint arrival;
      longint target;
      if (!$value$plusargs("end_offset=%d", end_offset)) end_offset = 0;
      check(addend_frac == 0 && offset_ppm == 0.0 && walk_ppb == 0.0,
            "the interval end case needs a whole ns addend, no offset and no walk");
      if (failures > 0) return;
      reset_block(8);
      set_small_correction_regs();
      wait_cycles(100);
      calibrate_model();

      // Put the edges a quarter interval before a boundary, as the half-interval case does
      start_ns = longint'(model.time_at(0) >>> 32);
      phase = longint'($ceil(plant.ref_pps.phase_ns));
      phase += (((-interval / 4 - start_ns - phase) % interval) + interval) % interval;
      h = plant.ref_pps.next_index;
      plant.ref_pps.phase_ns = real'(phase) - 0.1;
      ref_phase_ns = plant.ref_pps.phase_ns;

      // Edge h + 1 is the first edge of the pair, and edge h + 2 is moved onto the interval end after it
      predict_edge(h + 1, ts, arrival);
      e_first = arrival;
      e_end = model.find_end(arrival);
      target = e_end + end_offset;
      c = target - 9;
      b = 8 * c - longint'(des_latency) + 3;
      plant.ref_pps.move_ns[h+2] = plant.vcxo.true_at(real'(b) - 0.5) - plant.ref_pps.nominal(h + 2);
      check(longint'($ceil(plant.vcxo.pos_at(plant.ref_pps.nominal(h + 2) + plant.ref_pps.move_ns[h+2]))) == b,
            "edge not placed in its bin");
      $display("[%0d] first edge %0d arrives in cycle %0d, interval end in cycle %0d, edge %0d arrives in cycle %0d",
               bus.cycle, h + 1, e_first, e_end, h + 2, target);

      // Start the loop between edge h and edge h + 1
      predict_edge(h, ts, arrival);
      if (arrival + 50 > bus.cycle) wait_cycles(arrival + 50 - bus.cycle);
      loop_enable(1);
      wait_until_cycle(target + 20);
      check(ts_cycles.size() > 0 && ts_cycles[ts_cycles.size()-1] == target,
            $sformatf("last timestamp arrived in cycle %0d, expected %0d",
                      ts_cycles.size() > 0 ? ts_cycles[ts_cycles.size()-1] : -1, target));
      if (end_offset >= 0) begin
        check(servo_step_cycles.size() == 1 && servo_step_cycles[0] == target + 4,
              $sformatf("%0d servo steps, first in cycle %0d, expected the pair's step in cycle %0d",
                        servo_step_cycles.size(), servo_step_cycles.size() > 0 ? servo_step_cycles[0] : -1,
                        target + 4));
      end else begin
        check(servo_step_cycles.size() == 0, "the edge before the interval end made a pair");
      end
      wait_intervals(6, "after the interval end");
      if (end_offset < 0)
        check(servo_step_cycles.size() == 1, $sformatf("%0d servo steps after the replaced first edge, expected one",
                                                       servo_step_cycles.size()));
    endtask

    // The acquisition step meets a software step of one second and is held behind it
    task test_held_step();
      bit ok;
      int k;
      jd_servo_model::tu_t ts;
      longint arrival;
      longint r;
      jd_servo_model::tu_t second = jd_servo_model::tu_t'(64'd1_000_000_000) <<< 32;
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      loop_enable(1);
      while (!(model.state inside {jd_servo_model::ACQ_FIRST, jd_servo_model::ACQ_SECOND}) && edges_by(bus.cycle) < 6)
        wait_cycles(500);
      check(model.state inside {jd_servo_model::ACQ_FIRST, jd_servo_model::ACQ_SECOND}, "no first acquisition edge");
      if (failures > 0) return;
      k = edges_by(bus.cycle);
      predict_edge(k, ts, arrival);
      r = arrival + 4 - 20;
      $display("[%0d] second edge %0d expected in cycle %0d, software step of 1 s taken in cycle %0d", bus.cycle, k,
               arrival, r);
      software_step(r, second);
      wait_cycles(arrival + 400 - bus.cycle);
      check(ts_cycles.size() > 0 && ts_cycles[ts_cycles.size()-1] >= arrival - 2 &&
            ts_cycles[ts_cycles.size()-1] <= arrival + 2, "second edge not where it was predicted");
      if (ts_cycles.size() > 0) arrival = ts_cycles[ts_cycles.size()-1];
      check(servo_step_cycles.size() == 1 && servo_step_cycles[0] == arrival + 4,
            $sformatf("servo step in cycle %0d, expected %0d", servo_step_cycles.size() > 0 ? servo_step_cycles[0] : -1,
                      arrival + 4));
      check(applied_step_cycles.size() == 2 && applied_step_cycles[0] == r + 57 && applied_step_cycles[1] == r + 121,
            $sformatf("%0d steps applied, in cycles %0d and %0d, expected %0d and %0d", applied_step_cycles.size(),
                      applied_step_cycles.size() > 0 ? applied_step_cycles[0] : -1,
                      applied_step_cycles.size() > 1 ? applied_step_cycles[1] : -1, r + 57, r + 121));
      wait_lock(1, 30, ok);
      check(bus.time_now.sec >= 1, $sformatf("time in second %0d after a step of 1 s", bus.time_now.sec));
    endtask

    // Software steps of whole seconds while locked move nothing in the loop
    task test_whole_second();
      bit ok;
      int steps;
      jd_servo_model::tu_t second = jd_servo_model::tu_t'(64'd1_000_000_000) <<< 32;
      jd_servo_model::tu_t deltas[3];
      deltas = '{second, -second, 3 * second};
      start_locked(ok);
      if (!ok) return;
      foreach (deltas[i]) begin
        longint r;
        wait_intervals(3, "locked");
        steps = applied_step_cycles.size();
        r = bus.cycle + 20 + $urandom_range(0, 1000);
        software_step(r, deltas[i]);
        wait_intervals(5, "after the whole-second step");
        check(applied_step_cycles.size() == steps + 1 && applied_step_cycles[steps] == r + 57,
              $sformatf("software step %0d not applied in cycle %0d", i, r + 57));
        foreach (phase_log[j])
          if (phase_log[j].cycle > r)
            check(phase_log[j].value > -256 * longint'(bus.servo_regs.lock_thresh) &&
                  phase_log[j].value < 256 * longint'(bus.servo_regs.lock_thresh),
                  $sformatf("phase error %0d after a whole-second step", phase_log[j].value));
        check(bus.servo_status.locked && unlock_cycles.size() == 0, "lock lost at a whole-second step");
        $display("[%0d] step of %0d s taken, time in second %0d, still locked", bus.cycle,
                 longint'(deltas[i] / second), bus.time_now.sec);
      end
      check(bus.time_now.sec == 3, $sformatf("time in second %0d after steps of +1, -1 and +3 s", bus.time_now.sec));
    endtask

    // A reference phase jump rails the DAC word through the proportional term, then the loop recovers with an
    // overshoot that conditional integration keeps small
    task test_windup();
      bit ok;
      real jump_ns = 15.0;
      real margin_ns = 0.5;
      real errors[$];
      real errors_plain[$];
      real overshoot;
      real overshoot_plain;
      real measured;
      real y0;
      real delay_fraction;
      longint jump_cycle;
      int railed;
      int frames;
      bit crossed;
      if (!$value$plusargs("jump_ns=%f", jump_ns)) jump_ns = 15.0;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(4, "locked");
      wait_settled(future_edge(0) - 1);

      // Predict the recovery with and without conditional integration from the loop's present state
      y0 = plant.vcxo.freq_for(jd_servo_model::DacCenter);
      delay_fraction = real'(16 + 1 + 50 * (int'(bus.servo_regs.dac_div) + 1)) / (real'(ref_interval_ns) / 1.875);
      model.predict_recovery(model.integ, model.word, jump_ns + real'(bus.servo_status.phase_err) / 65536.0, y0,
                             delay_fraction, 80, errors);
      model.anti_windup = 0;
      model.predict_recovery(model.integ, model.word, jump_ns + real'(bus.servo_status.phase_err) / 65536.0, y0,
                             delay_fraction, 80, errors_plain);
      model.anti_windup = 1;
      overshoot = worst_overshoot(errors);
      overshoot_plain = worst_overshoot(errors_plain);
      $display("[%0d] predicted overshoot %0.3f ns with conditional integration, %0.3f ns without, bound %0.3f ns",
               bus.cycle, overshoot, overshoot_plain, overshoot + margin_ns);
      check(overshoot_plain > overshoot + margin_ns, "the bound does not tell the loop without conditional integration");

      // Move the reference and wait for the lock to return
      jump_cycle = bus.cycle;
      frames = plant.dac_words.size();
      plant.ref_pps.phase_ns += jump_ns;
      $display("[%0d] reference phase moved by %0.1f ns from edge %0d on", bus.cycle, jump_ns, plant.ref_pps.next_index);
      wait_lock(2, 80, ok);
      wait_intervals(4, "locked again");

      // Measure the railed words and the overshoot of the used errors
      railed = 0;
      for (int i = frames; i < plant.dac_words.size(); i++) if (plant.dac_words[i] == 0) railed++;
      measured = 0.0;
      crossed = 0;
      foreach (phase_log[i]) begin
        real e_ns = real'(phase_log[i].value) / 65536.0;
        if (phase_log[i].cycle < jump_cycle) continue;
        if (e_ns < 0.0) crossed = 1;
        if (crossed && -e_ns > measured) measured = -e_ns;
      end
      $display("RESULT windup: word at 0 for %0d intervals, overshoot %0.3f ns, predicted %0.3f ns, bound %0.3f ns, %0.3f ns predicted without conditional integration",
               railed, measured, overshoot, overshoot + margin_ns, overshoot_plain);
      check(railed >= 3, $sformatf("DAC word at the rail for %0d intervals, expected several", railed));
      check(crossed, "the error never crossed zero after the jump");
      check(measured <= overshoot + margin_ns, $sformatf("overshoot %0.3f ns above the bound %0.3f ns", measured,
                                                         overshoot + margin_ns));
    endtask

    // Largest error of the other sign after the first crossing of zero
    function real worst_overshoot(real errors[$]);
      real worst = 0.0;
      bit crossed = 0;
      foreach (errors[i]) begin
        if (errors[i] < 0.0) crossed = 1;
        if (crossed && -errors[i] > worst) worst = -errors[i];
      end
      return worst;
    endfunction

    // The reference returns for one edge and is lost again before the acquisition pair is complete
    task test_second_loss();
      bit ok;
      int k;
      int loss_flags;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(5, "locked");
      k = future_edge(1);
      for (int i = 0; i < 3; i++) plant.ref_pps.skip[k+i] = 1;
      for (int i = 4; i < 8; i++) plant.ref_pps.skip[k+i] = 1;
      $display("[%0d] reference lost at edges %0d to %0d, back for edge %0d, lost again at edges %0d to %0d", bus.cycle,
               k, k + 2, k + 3, k + 4, k + 7);
      wait_edge(k + 8);
      expect_events("ref_loss", 2);
      expect_events("ref_return", 2);
      expect_missing(6);
      loss_flags = 0;
      foreach (seen_flags[i]) if (seen_flags[i].name == "011") loss_flags++;
      check(loss_flags == 2, $sformatf("REF_LOST with HOLDOVER set %0d times, expected twice", loss_flags));
      wait_lock(2, 40, ok);
      check(servo_steps.size() == 2, $sformatf("%0d servo steps, expected two", servo_steps.size()));
    endtask
