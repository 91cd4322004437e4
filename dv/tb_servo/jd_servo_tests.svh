// Servo bench tests

    // Time in 2^-32 ns
    localparam longint BinTu = 64'h3C00_0000;

    function longint tai_tu(tai_t t);
      return (longint'(t.sec) * 64'd1_000_000_000 + longint'(t.ns)) * (64'd1 << 32) + longint'(t.frac);
    endfunction

    // Send one DAC word by software, which also turns the loop off
    task dac_write(logic [DacWidth-1:0] word);
      @(negedge bus.clk);
      bus.servo_regs.dac_manual = 1'b1;
      model_loop(0);
      @(negedge bus.clk);
      bus.servo_regs.dac_word = word;
      bus.servo_regs.dac_write = 1'b1;
      if (model_on) model.software_write(bus.cycle, word);
      @(negedge bus.clk);
      bus.servo_regs.dac_write = 1'b0;
    endtask

    // Open loop: timestamps follow the plant's edges and the DAC tunes the VCXO by the stated slope
    task test_plant();
      longint cal_cycle;
      longint cal_time;
      int first_ts;
      real span_ns;
      real expected_ns;
      reset_block(8);
      wait_cycles(200);

      // Calibrate the time model on one reading
      @(negedge bus.clk);
      cal_cycle = bus.cycle;
      cal_time = tai_tu(bus.time_now);
      wait_intervals(6, "free run");

      // Compare every timestamp with the pin bin of its edge
      check(ts_values.size() >= 4, $sformatf("%0d timestamps in 6 intervals", ts_values.size()));
      for (int i = 0; i < ts_values.size(); i++) begin
        longint expected = cal_time + (plant.ref_pps.edge_bins[i] - 8 * cal_cycle) * BinTu;
        check(tai_tu(ts_values[i]) == expected,
              $sformatf("timestamp %0d is %0d, expected %0d from pin bin %0d", i, tai_tu(ts_values[i]), expected,
                        plant.ref_pps.edge_bins[i]));
      end

      // Interval lengths against the offset
      for (int i = 1; i < ts_values.size(); i++) begin
        span_ns = real'(tai_tu(ts_values[i]) - tai_tu(ts_values[i-1])) / 4294967296.0;
        expected_ns = real'(ref_interval_ns) * (1.0 + plant.vcxo.freq);
        check(span_ns - expected_ns < 0.3 && expected_ns - span_ns < 0.3,
              $sformatf("interval %0d spans %0.3f ns, expected %0.3f ns", i, span_ns, expected_ns));
      end
      $display("[%0d] free run: %0d timestamps, last interval %0.3f ns at offset %0.4f ppm", bus.cycle,
               ts_values.size(), span_ns, plant.vcxo.freq * 1.0e6);

      // Tune by 65536 LSB and check the new interval
      first_ts = ts_values.size();
      dac_write(20'h90000);
      wait_intervals(5, "tuned");
      check(plant.dac_words.size() == 1 && plant.dac_words[0] == 20'h90000,
            $sformatf("%0d DAC frames decoded, expected one of 0x90000", plant.dac_words.size()));
      check(plant.dac_rx.half_min == 5 && plant.dac_rx.half_max == 5,
            $sformatf("DAC half periods %0d to %0d cycles, expected 5", plant.dac_rx.half_min,
                      plant.dac_rx.half_max));
      expected_ns = real'(ref_interval_ns) * (1.0 + plant.vcxo.freq_for(20'h90000));
      for (int i = first_ts + 1; i < ts_values.size(); i++) begin
        span_ns = real'(tai_tu(ts_values[i]) - tai_tu(ts_values[i-1])) / 4294967296.0;
        check(span_ns - expected_ns < 0.3 && expected_ns - span_ns < 0.3,
              $sformatf("tuned interval %0d spans %0.3f ns, expected %0.3f ns", i, span_ns, expected_ns));
      end
      $display("[%0d] tuned: last interval %0.3f ns at offset %0.4f ppm", bus.cycle, span_ns,
               plant.vcxo.freq * 1.0e6);
    endtask

    // Load the recommended loop settings at 1 ms, or the same loop gains scaled to 100 us
    task set_loop_regs();
      @(negedge bus.clk);
      if (ref_interval_ns == 1_000_000) begin
        bus.servo_regs.kp = 16'd26214;
        bus.servo_regs.ki = 16'd3277;
        bus.servo_regs.freq_gain = 16'hCCCD;
        bus.servo_regs.kp_shift = 5'd8;
        bus.servo_regs.ki_shift = 5'd8;
        bus.servo_regs.freq_shift = 5'd8;
      end else if (ref_interval_ns == 100_000 || ref_interval_ns == 10_000) begin
        // At 10 us the same values give a tenth of the loop gain
        bus.servo_regs.kp = 16'd16384;
        bus.servo_regs.ki = 16'd2048;
        bus.servo_regs.freq_gain = 16'd32768;
        bus.servo_regs.kp_shift = 5'd4;
        bus.servo_regs.ki_shift = 5'd4;
        bus.servo_regs.freq_shift = 5'd4;
      end else begin
        check(0, $sformatf("no loop settings for an interval of %0d ns", ref_interval_ns));
      end
      bus.servo_regs.avg_log2 = 4'd4;
      bus.servo_regs.lock_thresh = 16'd256;
      bus.servo_regs.lock_count = 8'd8;
      bus.servo_regs.loss_count = 8'd3;
      bus.servo_regs.accept_win = 16'd100;
      bus.servo_regs.glitch_min = 8'd8;
      override_loop_regs();
    endtask

    // Take register values given on the command line over the recommended ones
    function void override_loop_regs();
      int value;
      if ($value$plusargs("avg_log2=%d", value)) bus.servo_regs.avg_log2 = 4'(value);
      if ($value$plusargs("lock_thresh=%d", value)) bus.servo_regs.lock_thresh = 16'(value);
      if ($value$plusargs("lock_count=%d", value)) bus.servo_regs.lock_count = 8'(value);
      if ($value$plusargs("loss_count=%d", value)) bus.servo_regs.loss_count = 8'(value);
      if ($value$plusargs("accept_win=%d", value)) bus.servo_regs.accept_win = 16'(value);
      if ($value$plusargs("dac_div=%d", value)) bus.servo_regs.dac_div = 8'(value);
      $display("tb_servo: AVG_LOG2 %0d, LOCK_THRESH %0d, LOCK_COUNT %0d, LOSS_COUNT %0d, ACCEPT_WIN %0d, DAC_DIV %0d",
               bus.servo_regs.avg_log2, bus.servo_regs.lock_thresh, bus.servo_regs.lock_count,
               bus.servo_regs.loss_count, bus.servo_regs.accept_win, bus.servo_regs.dac_div);
    endfunction

    // Load gains that keep the frequency correction away from the clamps
    task set_small_correction_regs();
      @(negedge bus.clk);
      bus.servo_regs.kp = 16'd16384;
      bus.servo_regs.ki = 16'd2048;
      bus.servo_regs.kp_shift = 5'd4;
      bus.servo_regs.ki_shift = 5'd4;
      bus.servo_regs.freq_gain = 16'd1;
      bus.servo_regs.freq_shift = 5'd4;
      bus.servo_regs.avg_log2 = 4'd4;
      bus.servo_regs.lock_thresh = 16'd256;
      bus.servo_regs.lock_count = 8'd8;
      bus.servo_regs.loss_count = 8'd3;
      bus.servo_regs.accept_win = 16'd100;
      bus.servo_regs.glitch_min = 8'd8;
    endtask

    task loop_enable(bit enable);
      @(negedge bus.clk);
      bus.servo_regs.dac_manual = 1'b0;
      bus.servo_regs.loop_en = enable;
      model_loop(enable);
    endtask

    // Reference intervals from the first reference edge to a cycle
    function real intervals_since_first(longint cycle);
      return (plant.vcxo.true_at(real'(8 * cycle)) - ref_phase_ns) / real'(ref_interval_ns);
    endfunction

    // Time error statistics over the output edges of a window of intervals after lock
    task measure_window(longint lock_cycle, int count, output real rms_ps, output real peak_ps, output int edges);
      real sum_sq = 0.0;
      real lock_true = plant.vcxo.true_at(real'(8 * lock_cycle));
      int first_index = -1;
      peak_ps = 0.0;
      edges = 0;
      for (int i = 0; i < plant.meter.error_ps.size() && edges < count; i++) begin
        real t = plant.ref_pps.nominal(plant.meter.edge_index[i]);
        real err = plant.meter.error_ps[i];
        if (t <= lock_true) continue;
        if (first_index < 0) first_index = plant.meter.edge_index[i];
        check(plant.meter.edge_index[i] == first_index + edges,
              $sformatf("output PPS of interval %0d follows interval %0d", plant.meter.edge_index[i],
                        first_index + edges - 1));
        sum_sq += err * err;
        if (err > peak_ps) peak_ps = err;
        if (-err > peak_ps) peak_ps = -err;
        edges++;
      end
      rms_ps = edges > 0 ? $sqrt(sum_sq / real'(edges)) : 0.0;
    endtask

    // Lock and time error against the requirement, on the recommended 1 ms settings
    task test_lock();
      longint lock_cycle;
      real lock_intervals;
      real rms_ps;
      real peak_ps;
      int edges;
      int window;
      bit ok;
      if (!$value$plusargs("window=%d", window)) window = 200;
      start_locked(ok);
      if (!ok) return;
      lock_cycle = lock_cycles[0];
      lock_intervals = intervals_since_first(lock_cycle);

      // Measure the following intervals
      wait_intervals(window + 2, "tracking");
      measure_window(lock_cycle, window, rms_ps, peak_ps, edges);
      $display("RESULT lock %0.2f intervals (target 30), time error %0.1f ps RMS (target 150), %0.1f ps peak (target 500) over %0d intervals, offset %0.4f ppm",
               lock_intervals, rms_ps, peak_ps, edges, offset_ppm);
      check(lock_intervals <= 30.0, $sformatf("lock after %0.2f intervals, target 30", lock_intervals));
      check(edges == window, $sformatf("%0d output PPS edges measured after lock, expected %0d", edges, window));
      check(rms_ps < 150.0, $sformatf("time error %0.1f ps RMS, target below 150", rms_ps));
      check(peak_ps < 500.0, $sformatf("time error %0.1f ps peak, target below 500", peak_ps));
      check(unlock_cycles.size() == 0, $sformatf("lock lost %0d times", unlock_cycles.size()));
      check(servo_steps.size() == 1, $sformatf("%0d servo steps, expected one", servo_steps.size()));
      expect_missing(0);
      expect_events("doubled", 0);
      expect_events("outside", 0);
    endtask

    // Reset, start the loop and wait for lock
    task start_locked(output bit ok);
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      loop_enable(1);
      wait_lock(1, 40, ok);
    endtask

    // Wait for the n-th lock of the run
    task wait_lock(int n, int budget, output bit ok);
      for (int i = 0; i < budget && lock_cycles.size() < n; i++) wait_intervals(1, "acquisition");
      ok = lock_cycles.size() >= n;
      check(ok, $sformatf("lock %0d not reached within %0d intervals", n, budget));
      if (ok)
        $display("[%0d] lock %0d reached %0.2f intervals after the first reference edge", bus.cycle, n,
                 intervals_since_first(lock_cycles[n-1]));
    endtask

    // Index of a nominal edge that the plant has not generated yet
    function int future_edge(int ahead);
      return plant.ref_pps.next_index + ahead;
    endfunction

    // Wait until nominal edge k has reached the pin and its interval has ended
    task wait_edge(int k);
      while (edges_by(bus.cycle) <= k) wait_cycles(longint'(real'(ref_interval_ns) / 1.875 / 4.0));
      wait_intervals(1, $sformatf("after edge %0d", k));
    endtask

    task expect_events(string name, int expected);
      check(events(name) == expected, $sformatf("%0d %s events, expected %0d", events(name), name, expected));
    endtask

    // Missing intervals from the first acquisition step on, because the first acquisition can count one before
    // its first edge
    task expect_missing(int expected);
      longint from = servo_step_cycles.size() > 0 ? servo_step_cycles[0] : 0;
      int count = events_from("missing", from);
      check(count == expected, $sformatf("%0d missing intervals after the first step, expected %0d", count, expected));
    endtask

    // Missing reference edges, one alone and two in a row, below LOSS_COUNT
    task test_missing();
      bit ok;
      int k;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(5, "locked");
      k = future_edge(1);
      plant.ref_pps.skip[k] = 1;
      plant.ref_pps.skip[k+5] = 1;
      plant.ref_pps.skip[k+6] = 1;
      $display("[%0d] dropping reference edges %0d, %0d and %0d", bus.cycle, k, k + 5, k + 6);
      wait_edge(k + 8);
      expect_missing(3);
      expect_events("ref_loss", 0);
      check(unlock_cycles.size() == 0, "lock lost on a missing edge");
      check(bus.servo_status.locked, "not locked after the missing edges");
    endtask

    // Doubled edges inside the window, an edge outside it, and a doubled edge while tracking
    task test_doubled();
      bit ok;
      int k;
      plant.ref_pps.width_ns = 20.0;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(5, "locked");
      k = future_edge(1);
      plant.ref_pps.extra_after_ns[k] = 60.0;
      plant.ref_pps.extra_width_ns[k] = 20.0;
      plant.ref_pps.extra_after_ns[k+2] = real'(ref_interval_ns) / 4.0;
      plant.ref_pps.extra_width_ns[k+2] = 20.0;
      plant.ref_pps.move_ns[k+4] = 5.0;
      plant.ref_pps.extra_after_ns[k+5] = real'(ref_interval_ns) / 4.0;
      plant.ref_pps.extra_width_ns[k+5] = 20.0;
      $display("[%0d] second pulse 60 ns after edge %0d, a quarter interval after edges %0d and %0d, edge %0d 5 ns late",
               bus.cycle, k, k + 2, k + 5, k + 4);
      wait_edge(k + 6);
      wait_lock(2, 30, ok);
      expect_events("doubled", 2);
      expect_events("outside", 1);
      expect_missing(0);
      check(unlock_cycles.size() == 1, $sformatf("lock lost %0d times, expected once at the late edge",
                                                 unlock_cycles.size()));
    endtask

    // Glitches shorter than GLITCH_MIN, one between edges and one in place of an edge
    task test_glitch();
      bit ok;
      int k;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(5, "locked");
      k = future_edge(1);
      plant.ref_pps.extra_after_ns[k] = real'(ref_interval_ns) / 4.0;
      plant.ref_pps.extra_width_ns[k] = 3.0 * jd_vcxo::BinNs;
      plant.ref_pps.width_at[k+3] = 4.0 * jd_vcxo::BinNs;
      $display("[%0d] glitch after edge %0d, edge %0d replaced by a glitch", bus.cycle, k, k + 3);
      wait_edge(k + 5);
      expect_events("glitch", 2);
      expect_missing(1);
      check(unlock_cycles.size() == 0, "lock lost on a glitch");
    endtask

    // Edges outside the acceptance window, late and early
    task test_outside();
      bit ok;
      int k;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(5, "locked");
      k = future_edge(1);
      plant.ref_pps.move_ns[k] = 300.0;
      plant.ref_pps.move_ns[k+3] = -300.0;
      $display("[%0d] edge %0d 300 ns late, edge %0d 300 ns early", bus.cycle, k, k + 3);
      wait_edge(k + 5);
      expect_events("outside", 2);
      expect_missing(2);
      expect_events("doubled", 0);
      check(unlock_cycles.size() == 0, "lock lost on an edge outside the window");
    endtask

    // Reference loss into holdover, drift on the held word, and reacquisition
    task test_holdover();
      bit ok;
      int k;
      int lost = 15;
      real predicted;
      real slope;
      real sx = 0.0, sy = 0.0, sxx = 0.0, sxy = 0.0;
      int n = 0;
      longint return_cycle;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(20, "locked");
      k = future_edge(1);
      plant.ref_pps.lost_from = k;
      plant.ref_pps.lost_to = k + lost - 1;
      $display("[%0d] reference lost from edge %0d for %0d edges", bus.cycle, k, lost);

      // Step the free-running offset by 0.5 ppm just after the last edge
      wait_edge(k - 1);
      plant.vcxo.shift_offset(0.5e-6, real'(8 * bus.cycle));
      plant.ref_pps.place(plant.vcxo);
      wait_intervals(4, "losing");
      check(bus.servo_status.holdover && bus.servo_status.ref_lost && !bus.servo_status.locked,
            "holdover and reference lost not set after LOSS_COUNT missing intervals");
      expect_events("ref_loss", 1);
      predicted = -plant.vcxo.freq_for(plant.vcxo.dac) * real'(ref_interval_ns) * 1000.0;

      // Fit the drift of the output PPS over the held intervals
      wait_edge(k + lost - 1);
      foreach (plant.meter.edge_index[i]) begin
        int index = plant.meter.edge_index[i];
        if (index >= k + 4 && index < k + lost) begin
          sx += real'(index);
          sy += plant.meter.error_ps[i];
          sxx += real'(index) * real'(index);
          sxy += real'(index) * plant.meter.error_ps[i];
          n++;
        end
      end
      slope = n > 2 ? (real'(n) * sxy - sx * sy) / (real'(n) * sxx - sx * sx) : 0.0;
      $display("RESULT holdover drift %0.1f ps per interval over %0d intervals, %0.1f predicted from DAC word 0x%05h",
               slope, n, predicted, plant.vcxo.dac);
      check(n >= 8, $sformatf("%0d output PPS edges in holdover", n));
      check(slope - predicted < 40.0 && predicted - slope < 40.0,
            $sformatf("holdover drift %0.1f ps per interval, predicted %0.1f", slope, predicted));

      // Reacquire on the returned reference
      return_cycle = bus.cycle;
      wait_lock(2, 30, ok);
      expect_events("ref_return", 1);
      expect_missing(3);
      if (ok) begin
        real relock = real'(lock_cycles[1] - return_cycle) * 1.875 / real'(ref_interval_ns);
        $display("RESULT relock %0.2f intervals after the reference returned (target 30)", relock);
      end
      check(servo_steps.size() == 2, $sformatf("%0d servo steps, expected two", servo_steps.size()));
    endtask

    // Timestamp that carries into the next second, from a word cycle before it
    task test_ts_carry();
      int k;
      bit found = 0;
      jd_servo_model::tu_t second = jd_servo_model::tu_t'(64'd2_000_000_000) <<< 32;
      jd_servo_model::tu_t offset = jd_servo_model::tu_t'(32'd214_748_365);
      check(des_latency == 0, "the carry case needs DES_LATENCY 0");
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      place_second_edge(second + offset, k, 1);
      $display("[%0d] edge %0d placed 0.05 ns after second 2, in a deserializer bin above 0", bus.cycle, k);
      wait_intervals(k + 2 - edges_by(bus.cycle), "free run");
      foreach (ts_values[i])
        if (ts_values[i].sec == 2 && ts_values[i].ns == 0 && ts_values[i].frac == offset[31:0]) found = 1;
      check(found, "no timestamp of 2 s + 0.05 ns");
    endtask

    // Reference phase jump beyond the error range while tracking, which must lead to a new acquisition
    task test_phase_jump();
      bit ok;
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      loop_enable(1);
      while (servo_steps.size() == 0 && edges_by(bus.cycle) < 8) wait_intervals(1, "acquisition");
      check(servo_steps.size() == 1, "no acquisition step");
      wait_intervals(2, "tracking");
      plant.ref_pps.phase_ns += 40_000.0;
      $display("[%0d] reference phase moved by 40 us from edge %0d on", bus.cycle, plant.ref_pps.next_index);
      wait_lock(1, 30, ok);
      check(servo_steps.size() == 2, $sformatf("%0d servo steps, expected two", servo_steps.size()));
      check(model.range_errors == 1, $sformatf("model saw %0d out-of-range errors, expected one", model.range_errors));
    endtask

    // Loop off and on mid-run, with a software DAC word in between
    task test_toggle();
      bit ok;
      int frames;
      start_locked(ok);
      if (!ok) return;
      wait_intervals(3, "locked");
      loop_enable(0);
      frames = plant.dac_words.size();
      wait_intervals(3, "loop off");
      check(plant.dac_words.size() == frames, "DAC frames sent with the loop off");
      check(!bus.servo_status.locked && !bus.servo_status.holdover && !bus.servo_status.ref_lost,
            "flags not cleared with the loop off");
      expect_events("lock_lost", 1);
      dac_write(20'h7F000);
      wait_intervals(2, "software word");
      check(plant.vcxo.dac == 20'h7F000, $sformatf("DAC holds 0x%05h after a software write", plant.vcxo.dac));
      loop_enable(1);
      wait_lock(2, 30, ok);
      expect_events("lock_gained", 2);
      check(servo_steps.size() == 2, $sformatf("%0d servo steps, expected two", servo_steps.size()));
    endtask

    // Split a time difference in 2^-32 ns into step fields
    function step_t make_step(jd_servo_model::tu_t delta);
      step_t st;
      jd_servo_model::tu_t ns_total = delta >>> 32;
      jd_servo_model::tu_t sec = ns_total / 1_000_000_000;
      if (ns_total < 0 && ns_total % 1_000_000_000 != 0) sec -= 1;
      st.valid = 1'b1;
      st.sec = SecWidth'(sec);
      st.ns = (NsWidth + 1)'(ns_total - sec * 1_000_000_000);
      st.frac = FracWidth'(delta);
      return st;
    endfunction

    // Predict the timestamp and arrival cycle of nominal edge k from the plant and the model
    function void predict_edge(int k, output jd_servo_model::tu_t ts, output longint arrival);
      longint b = longint'($ceil(plant.vcxo.pos_at(plant.ref_pps.nominal(k))));
      longint c = (b + longint'(des_latency)) >>> 3;
      ts = model.time_at(c) + jd_servo_model::tu_t'(b - 8 * c) * (model.addend >>> 3);
      arrival = c + 9;
    endfunction

    // Software step that puts the second acquisition edge, or a later one in a chosen bin, at a chosen time
    task place_second_edge(jd_servo_model::tu_t target, output int k, input int min_bin = 0);
      jd_servo_model::tu_t ts;
      longint arrival;
      step_t st;
      k = edges_by(bus.cycle) + 1;
      while (((longint'($ceil(plant.vcxo.pos_at(plant.ref_pps.nominal(k)))) + longint'(des_latency)) & 7) < min_bin) k++;
      predict_edge(k, ts, arrival);
      st = make_step(target - ts);
      $display("[%0d] stepping the time by %0d ns so that edge %0d lands at the chosen time", bus.cycle,
               longint'((target - ts) >>> 32), k);
      @(negedge bus.clk);
      bus.sw_step = st;
      @(negedge bus.clk);
      bus.sw_step = '0;
      wait_cycles(100);
      check(applied_step_cycles.size() == 1, "software step not applied");
    endtask

    // Acquisition step across a seconds rollover (forward) or just after one (backward)
    task test_rollover(bit forward);
      int k;
      bit ok;
      longint j;
      jd_servo_model::tu_t second = jd_servo_model::tu_t'(64'd2_000_000_000) <<< 32;
      jd_servo_model::tu_t offset = jd_servo_model::tu_t'(10_000) <<< 32;
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      place_second_edge(forward ? second - offset : second + offset, k);
      wait_cycles(200);
      loop_enable(1);
      while (servo_steps.size() == 0 && edges_by(bus.cycle) < k + 3) wait_intervals(1, "acquisition");
      check(servo_steps.size() == 1, "no acquisition step");
      wait_cycles(100);
      if (applied_step_cycles.size() >= 2) begin
        j = applied_step_cycles[1] + 7;
        $display("[%0d] servo step of %0d ns applied in cycle %0d, time before it %0d ns", bus.cycle,
                 longint'(step_to_tu(servo_steps[0]) >>> 32), j, longint'(model.time_at(j - 1) >>> 32));
        check(model.time_at(j - 1) < second == forward,
              $sformatf("time before the step is %s second 2", forward ? "not below" : "below"));
        check(model.time_at(j) >= second, "time after the step is below second 2");
        check(tai_to_tu(bus.time_now) == model.time_at(bus.cycle), "time after the step differs from the model");
        check(bus.time_now.sec == 2, $sformatf("time after the step in second %0d", bus.time_now.sec));
      end else begin
        check(0, "servo step not applied by the time base");
      end
      wait_lock(1, 30, ok);
    endtask

    // Acquisition step with a launch grid point next to it, every launch on the grid
    task test_step_launch();
      int k;
      bit ok;
      jd_servo_model::tu_t ts;
      jd_servo_model::tu_t t_step;
      jd_servo_model::tu_t t0;
      jd_servo_model::tu_t period = jd_servo_model::tu_t'(10_000) <<< 32;
      jd_servo_model::tu_t bin;
      longint arrival;
      ring_entry_t entry;
      int skipped;
      longint last_index;
      reset_block(8);
      set_loop_regs();
      wait_cycles(100);
      calibrate_model();
      bin = model.addend >>> 3;

      // Predict the step cycle from the second edge after enabling
      k = edges_by(bus.cycle) + 1;
      predict_edge(k, ts, arrival);
      t_step = model.time_at(arrival + 4 + 64);

      // Put a grid point 5 ns before the step, a whole number of periods after t0
      t0 = ((t_step >>> 32) - 5) <<< 32;
      while (t0 - period > model.time_at(bus.cycle) + (jd_servo_model::tu_t'(20_000) <<< 32)) t0 -= period;
      entry = '0;
      entry.valid = 1'b1;
      entry.cfg.period_ns = PeriodNsWidth'(10_000);
      entry.cfg.gate_bins = 10'd64;
      @(negedge bus.clk);
      bus.ring[0] = entry;
      bus.ring_cur_idx = '0;
      bus.sched_cmd.t0_sec = SecWidth'((t0 >>> 32) / 1_000_000_000);
      bus.sched_cmd.t0_ns = NsWidth'((t0 >>> 32) % 1_000_000_000);
      bus.sched_cmd.arm = 1'b1;
      @(negedge bus.clk);
      bus.sched_cmd.arm = 1'b0;
      wait_cycles(20);
      check(bus.sched_status.armed, "scheduler not armed");
      $display("[%0d] armed with t0 %0d ns, step expected near %0d ns", bus.cycle, t0 >>> 32, t_step >>> 32);
      loop_enable(1);
      wait_lock(1, 30, ok);
      wait_intervals(3, "locked");

      // Check every launch against the grid in the block's time
      skipped = 0;
      foreach (launch_pin[i]) begin
        jd_servo_model::tu_t offset = launch_pin[i] - t0;
        jd_servo_model::tu_t index = (offset + period - 1) / period;
        jd_servo_model::tu_t early = t0 + index * period - launch_pin[i];
        check(early >= 0 && early <= bin, $sformatf("launch %0d is %0d tu before grid point %0d", i,
                                                    longint'(early), longint'(index)));
        if (i > 0) begin
          check(longint'(index) > last_index, $sformatf("launch %0d at grid point %0d after grid point %0d", i,
                                                        longint'(index), last_index));
          skipped += int'(longint'(index) - last_index - 1);
        end
        last_index = longint'(index);
      end
      check(skipped == launch_skips, $sformatf("%0d grid points passed over, %0d counted as skipped", skipped,
                                               launch_skips));
      check(applied_step_cycles.size() == 1, "servo step not applied");
      check(bus.sched_status.armed, "scheduler disarmed by the servo step");
      check(launch_pin.size() > 100, $sformatf("%0d launches", launch_pin.size()));
      if (servo_steps.size() > 0)
        $display("[%0d] %0d launches checked against the grid, %0d grid points skipped, servo step of %0d ns",
                 bus.cycle, launch_pin.size(), launch_skips, longint'(step_to_tu(servo_steps[0]) >>> 32));
    endtask

    // Acquisition pair that drifts by exactly half an interval, upward (wrapped) or downward (kept)
    task test_acq_half(bit upward);
      longint interval = ref_interval_ns;
      longint half16 = interval <<< 15;
      longint start_ns;
      longint phase;
      longint e16[2];
      longint drift;
      longint integ;
      longint expected;
      longint limit;
      jd_servo_model::tu_t ts;
      longint arrival;
      int h;
      int first_ts;

      // Need whole bins on the pins and a plant without drift
      check(addend_frac == 0 && interval % 4 == 0 && offset_ppm == 0.0 && walk_ppb == 0.0,
            "the half-interval case needs a whole ns addend, R a multiple of 4 ns, no offset and no walk");
      if (failures > 0) return;
      reset_block(8);

      set_small_correction_regs();
      wait_cycles(100);
      calibrate_model();

      // Put every new edge a quarter interval before a boundary of the block's time
      check((model.time_at(0) & 64'hFFFF_FFFF) == 0, "block time of pin bin 0 is not a whole ns");
      start_ns = longint'(model.time_at(0) >>> 32);
      phase = longint'($ceil(plant.ref_pps.phase_ns));
      phase += (((-interval / 4 - start_ns - phase) % interval) + interval) % interval;
      h = plant.ref_pps.next_index;

      // Start each edge 0.1 ns before its bin, because the plant maps a pulse that is still high again on a
      // DAC frame, and an edge exactly on a bin start can then move to the next bin by rounding
      plant.ref_pps.phase_ns = real'(phase) - 0.1;
      ref_phase_ns = plant.ref_pps.phase_ns;

      // Move one edge of the pair half an interval late
      if (upward) plant.ref_pps.move_ns[h+2] = real'(interval / 2);
      else plant.ref_pps.move_ns[h+1] = real'(interval / 2);
      $display("[%0d] reference phase %0d ns from edge %0d, edge %0d moved by %0d ns", bus.cycle, phase, h,
               upward ? h + 2 : h + 1, interval / 2);

      // Start the loop between edge h and edge h + 1
      predict_edge(h, ts, arrival);
      if (arrival + 50 > bus.cycle) wait_cycles(arrival + 50 - bus.cycle);
      first_ts = ts_values.size();
      loop_enable(1);
      $display("[%0d] loop on after the timestamp of edge %0d", bus.cycle, h);

      // Wait for the acquisition pair
      limit = bus.cycle + 4 * interval;
      while (ts_values.size() < first_ts + 2 && bus.cycle < limit) wait_cycles(500);
      check(ts_values.size() >= first_ts + 2, "acquisition pair not timestamped");
      if (ts_values.size() < first_ts + 2) return;
      wait_cycles(3000);

      // Drift of the pair against the boundary
      for (int i = 0; i < 2; i++) e16[i] = longint'(model.error_tu(tai_to_tu(ts_values[first_ts+i])) >>> 16);
      drift = e16[1] - e16[0];
      $display("[%0d] acquisition edges at %0d and %0d (2^-16 ns), drift %0d, half interval %0d", bus.cycle,
               e16[0], e16[1], drift, half16);
      check(drift == (upward ? half16 : -half16),
            $sformatf("drift %0d, expected %0d", drift, upward ? half16 : -half16));

      // Both drifts become -R·2^15 because the wrap takes D >= R·2^15 and leaves D = -R·2^15
      integ = longint'(jd_servo_model::DacCenter) <<< 16;
      integ -= 256 * model.round_shift(longint'(bus.servo_regs.freq_gain) * -half16, int'(bus.servo_regs.freq_shift));
      expected = model.clamp(model.clamp(integ, 0, jd_servo_model::IMax) >>> 16, 0, jd_servo_model::WordMax);
      check(plant.dac_words.size() >= 1, "no DAC frame after the frequency correction");
      if (plant.dac_words.size() >= 1) begin
        $display("[%0d] first loop word 0x%05h, expected 0x%05h", bus.cycle, plant.dac_words[0], expected);
        check(longint'(plant.dac_words[0]) == expected,
              $sformatf("word 0x%05h after the frequency correction, expected 0x%05h", plant.dac_words[0], expected));
      end
      model.resolve_dac(bus.cycle);
      check(model.dac_words.size() >= 1 && model.dac_words[0].value == expected,
            "model's word after the frequency correction differs from the formula");
      check(servo_steps.size() == 1, $sformatf("%0d servo steps, expected one", servo_steps.size()));
    endtask

    task run_test(string name);
      case (name)
        "plant": test_plant();
        "lock": test_lock();
        "missing": test_missing();
        "doubled": test_doubled();
        "glitch": test_glitch();
        "outside": test_outside();
        "holdover": test_holdover();
        "rollover_forward": test_rollover(1);
        "rollover_backward": test_rollover(0);
        "step_launch": test_step_launch();
        "toggle": test_toggle();
        "phase_jump": test_phase_jump();
        "ts_carry": test_ts_carry();
        "acq_half": test_acq_half(1);
        "acq_half_neg": test_acq_half(0);
        "dac_busy": test_dac_busy();
        "zero_settings": test_zero_settings();
        "avg_ends": test_avg_ends();
        "accept_edges": test_accept_edges();
        "edge_at_end": test_edge_at_end();
        "held_step": test_held_step();
        "whole_second": test_whole_second();
        "windup": test_windup();
        "second_loss": test_second_loss();
        "cold_loss": test_cold_loss();
        "first_loss": test_first_loss();
        "track_loss": test_track_loss();
        "off_acquiring": test_off_acquiring();
        "locked_range": test_locked_range();
        "loss_at_end": test_loss_at_end();
        default: check(0, {"unknown test ", name});
      endcase
    endtask
