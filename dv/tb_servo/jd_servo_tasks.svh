// Servo bench tasks

    // Addend, 1.875 ns unless a whole number of ns is given
    logic [AddendNsWidth-1:0] addend_ns;
    logic [FracWidth-1:0] addend_frac;

    // Reference pulse width at the pin
    localparam real RefWidthNs = 2000.0;

    function new(virtual tb_servo_if bus);
      string offset_arg;
      this.bus = bus;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test_name)) test_name = "lock";
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd1_000_000;
      if (!$value$plusargs("ser_latency=%d", ser_latency)) ser_latency = 11;
      if (!$value$plusargs("des_latency=%d", des_latency)) des_latency = 13;
      if (!$value$plusargs("ref_interval=%d", ref_interval_ns)) ref_interval_ns = 1_000_000;
      if (!$value$plusargs("walk_ppb=%f", walk_ppb)) walk_ppb = 0.05;
      if ($value$plusargs("addend_ns=%d", addend_ns)) begin
        addend_frac = '0;
      end else begin
        addend_ns = 4'd1;
        addend_frac = 32'hE000_0000;
      end
      rng = new(seed);

      // Draw the initial offset, or take an end of the range
      if (!$value$plusargs("offset=%s", offset_arg)) offset_arg = "random";
      case (offset_arg)
        "max": offset_ppm = 2.0;
        "min": offset_ppm = -2.0;
        "zero": offset_ppm = 0.0;
        default: offset_ppm = -2.0 + 4.0 * rng.uniform();
      endcase
      ref_phase_ns = real'(ref_interval_ns) * (0.1 + 0.8 * rng.uniform());
      $display("tb_servo: test %s seed %0d offset %0.4f ppm walk %0.3f ppb per interval", test_name, seed,
               offset_ppm, walk_ppb);
      $display("tb_servo: interval %0d ns, first reference edge at %0.3f ns, latencies %0d and %0d bins",
               ref_interval_ns, ref_phase_ns, ser_latency, des_latency);
      build_plant(ref_phase_ns);
      model = new();
      model_on = 0;
      last_flags = 3'b000;
      ts_checked = 0;
      failures = 0;
      last_locked = 0;
      time_backward = 0;
      step_effect_cycle = -1;
      drive_defaults();
    endfunction

    // Build the plant with the current settings and the specification's tuning slope
    function void build_plant(real phase_ns);
      plant = new(seed + 11, offset_ppm * 1.0e-6, jd_servo_model::DacSlope, jd_servo_model::DacCenter, walk_ppb * 1.0e-9, phase_ns,
                  real'(ref_interval_ns), RefWidthNs, des_latency, ser_latency);

      // Take the addend as the nominal time per cycle, so a bin of the pins lasts a bin of the block
      plant.vcxo.bin_ns = (real'(addend_ns) + real'(addend_frac) / 4294967296.0) / 8.0;
    endfunction

    function void check(bit condition, string what);
      if (!condition) begin
        failures++;
        if (failures <= 40) $display("[%0d] CHECK FAILED: %s", bus.cycle, what);
      end
    endfunction

    // Register values after reset, with the bench's latencies and interval
    function void drive_defaults();
      tb_regs_t tb;
      servo_regs_t sr;
      tb = '0;
      tb.addend.ns = addend_ns;
      tb.addend.frac = addend_frac;
      tb.ref_interval = NsWidth'(ref_interval_ns);
      tb.pps_width = 16'd4267;
      tb.ser_latency = ExtLatencyWidth'(ser_latency);
      tb.des_latency = ExtLatencyWidth'(des_latency);
      bus.tb_regs = tb;
      sr = '0;
      sr.dac_word = 20'h80000;
      sr.dac_div = 8'd4;
      sr.glitch_min = 8'd8;
      sr.accept_win = 16'd1000;
      sr.lock_count = 8'd8;
      sr.loss_count = 8'd3;
      sr.avg_log2 = 4'd4;
      bus.servo_regs = sr;
      bus.sw_step = '0;
      bus.sched_cmd = '0;
      bus.ring = '0;
      bus.ring_cur_idx = '0;
    endfunction

    // Wait by one delay rather than edge by edge
    task wait_cycles(longint count);
      if (count > 4) #((count - 1) * 1875 + 100);
      else if (count > 1) repeat (count - 1) @(posedge bus.clk);
      if (count > 0) @(posedge bus.clk);
    endtask

    task reset_block(int unsigned cycles);
      bus.rst_n <= 1'b0;
      repeat (cycles) @(posedge bus.clk);
      bus.rst_n <= 1'b1;
      @(posedge bus.clk);
    endtask

    // Advance the plant and the checkers by one cycle; returns the next reference word
    function logic [SerBins-1:0] tick(longint cycle, logic sclk, logic sync_n, logic sdin);
      servo_events_t ev = bus.servo_events;
      servo_status_t st = bus.servo_status;
      if (bus.rst_n !== 1'b1) begin
        high_edges = 0;
        return '0;
      end
      if (high_edges < 3) high_edges++;

      // Record the interval ends at the servo's phase input
      if (bus.ref_phase_ns >= bus.tb_regs.ref_interval / 2 && !phase_past_half && high_edges >= 3)
        port_ends.push_back(cycle);
      phase_past_half = bus.ref_phase_ns >= bus.tb_regs.ref_interval / 2;

      // Count the event strobes
      if (ev != '0) log_events(cycle, ev);
      if (ev.ts_new) begin
        ts_values.push_back(st.ref_ts);
        ts_cycles.push_back(cycle);
      end

      // Track flag changes
      if ({st.locked, st.holdover, st.ref_lost} !== last_flags) begin
        jd_servo_model::event_t ev;
        ev.cycle = cycle;
        ev.name = $sformatf("%0d%0d%0d", st.locked, st.holdover, st.ref_lost);
        seen_flags.push_back(ev);
        last_flags = {st.locked, st.holdover, st.ref_lost};
      end
      if (st.locked !== last_locked) begin
        if (st.locked) lock_cycles.push_back(cycle);
        else unlock_cycles.push_back(cycle);
        last_locked = st.locked;
      end

      // Log servo and applied steps
      if (bus.servo_step.valid) begin
        servo_step_cycles.push_back(cycle);
        servo_steps.push_back(bus.servo_step);
      end
      if (bus.step_applied.valid) begin
        applied_step_cycles.push_back(cycle);
        step_effect_cycle = cycle + 7;
      end

      if (model_on) model_tick(cycle, ev, st);

      // Check that time never decreases outside a step
      if (high_edges >= 3 && bus.time_now < last_time && cycle != step_effect_cycle) begin
        time_backward++;
        if (time_backward <= 4)
          $display("[%0d] time went from %0d.%09d to %0d.%09d", cycle, last_time.sec, last_time.ns,
                   bus.time_now.sec, bus.time_now.ns);
      end
      last_time = bus.time_now;
      return plant.tick(cycle, sclk, sync_n, sdin, bus.pps_out);
    endfunction

    function void log_events(longint cycle, servo_events_t ev);
      if (ev.glitch) count_event("glitch", cycle);
      if (ev.doubled) count_event("doubled", cycle);
      if (ev.missing) count_event("missing", cycle);
      if (ev.outside) count_event("outside", cycle);
      if (ev.ref_loss) count_event("ref_loss", cycle);
      if (ev.lock_gained) count_event("lock_gained", cycle);
      if (ev.lock_lost) count_event("lock_lost", cycle);
      if (ev.ref_return) count_event("ref_return", cycle);
      if (ev.ts_new) count_event("ts_new", cycle);
    endfunction

    function void count_event(string name, longint cycle);
      if (!event_count.exists(name)) event_count[name] = 0;
      event_count[name]++;
      if (name != "ts_new") begin
        jd_servo_model::event_t ev;
        ev.cycle = cycle;
        ev.name = name;
        seen_events.push_back(ev);
      end
    endfunction

    function int events(string name);
      return event_count.exists(name) ? event_count[name] : 0;
    endfunction

    // Nominal reference edges that reached the pin by this cycle
    function int edges_by(longint cycle);
      real t = plant.vcxo.true_at(real'(8 * cycle));
      if (t < ref_phase_ns) return 0;
      return int'($floor((t - ref_phase_ns) / real'(ref_interval_ns))) + 1;
    endfunction

    // Wait for a number of reference intervals, reporting progress
    task wait_intervals(int count, string what);
      longint cycles_per = longint'(real'(ref_interval_ns) / 1.875);
      for (int i = 0; i < count; i++) begin
        wait_cycles(cycles_per);
        if ((i + 1) % 20 == 0 || i + 1 == count) begin
          $display("[%0d] %s: %0d of %0d intervals, locked %0d, holdover %0d, reference lost %0d, DAC 0x%05h",
                   bus.cycle, what, i + 1, count, bus.servo_status.locked, bus.servo_status.holdover,
                   bus.servo_status.ref_lost, plant.vcxo.dac);
          $fflush();
        end
      end
    endtask

    task finish_test();
      wait_cycles(4);

      // Let a DAC frame in flight finish, so that the decoder holds every frame the model started
      if (model_on) begin
        model.resolve_dac(bus.cycle);
        for (int i = 0; i < 4 && model.dac_free > bus.cycle; i++) begin
          wait_cycles(model.dac_free - bus.cycle + 4);
          model.resolve_dac(bus.cycle);
        end
      end
      if (model_on) begin
        @(negedge bus.clk);
        check(tai_to_tu(bus.time_now) == model.time_at(bus.cycle),
              $sformatf("time %0d.%09d differs from the model's by %0d tu", bus.time_now.sec, bus.time_now.ns,
                        longint'(tai_to_tu(bus.time_now) - model.time_at(bus.cycle))));
      end
      compare_model();
      check(time_backward == 0, $sformatf("time moved backward %0d times outside a step", time_backward));
      check(plant.dac_rx.bad_frames == 0, $sformatf("%0d malformed DAC frames", plant.dac_rx.bad_frames));
      if (failures == 0) $display("TEST PASSED: %s", test_name);
      else $display("TEST FAILED: %s with %0d failed checks", test_name, failures);
    endtask

    // Model hooks

    function jd_servo_model::tu_t tai_to_tu(tai_t t);
      return ((jd_servo_model::tu_t'(t.sec) * 64'd1_000_000_000 + jd_servo_model::tu_t'(t.ns)) <<< 32) +
          jd_servo_model::tu_t'(t.frac);
    endfunction

    function jd_servo_model::tu_t step_to_tu(step_t s);
      return ((jd_servo_model::tu_t'(s.sec) * 64'sd1_000_000_000 + jd_servo_model::tu_t'(s.ns)) <<< 32) +
          jd_servo_model::tu_t'({1'b0, s.frac});
    endfunction

    // Start the model's time on one reading of the time base
    task calibrate_model();
      @(negedge bus.clk);
      model.configure(bus.servo_regs, ref_interval_ns, jd_servo_model::tu_t'({addend_ns, addend_frac}));
      model.calibrate(bus.cycle, tai_to_tu(bus.time_now));
      model_on = 1;
    endtask

    // Tell the model that the loop port changes from this cycle on
    function void model_loop(bit enable);
      if (!model_on) return;
      model.configure(bus.servo_regs, ref_interval_ns, model.addend);
      if (enable) begin
        model.activate(bus.cycle);
        loop_on_cycle = bus.cycle;
      end else begin
        model.deactivate(bus.cycle);
      end
    endfunction

    // Feed the model in cycle order and check its timed values
    function void model_tick(longint cycle, servo_events_t ev, servo_status_t st);
      while (model.next_end >= 0 && model.next_end <= cycle) model.interval_end(model.next_end);
      if (ev.ts_new) model.timestamp(cycle, tai_to_tu(st.ref_ts));
      if (bus.step_applied.valid) model.apply_step(cycle + 7, step_to_tu(bus.step_applied));
      while (model.phase_err.size() > 0 && model.phase_err[0].cycle <= cycle) begin
        jd_servo_model::value_t v = model.phase_err.pop_front();
        if (v.cycle == cycle) begin
          jd_servo_model::value_t seen;
          check(longint'(st.phase_err) == v.value,
                $sformatf("PHASE_ERR %0d, expected %0d", st.phase_err, v.value));
          seen.cycle = cycle;
          seen.value = longint'(st.phase_err);
          phase_log.push_back(seen);
        end
      end
      while (model.dac_avg.size() > 0 && model.dac_avg[0].cycle <= cycle) begin
        jd_servo_model::value_t v = model.dac_avg.pop_front();
        if (v.cycle == cycle)
          check(longint'(st.dac_avg) == v.value, $sformatf("DAC_AVG 0x%05h, expected 0x%05h", st.dac_avg, v.value));
      end

      // Predict each finished pulse's timestamp or glitch from its pin bins
      while (plant.ref_pps.done_high.size() > 0) begin
        longint high = plant.ref_pps.done_high.pop_front();
        longint low = plant.ref_pps.done_low.pop_front();
        longint width = bus.servo_regs.glitch_min > 0 ? longint'(bus.servo_regs.glitch_min) : 1;
        longint port = high + longint'(des_latency);
        longint c = port >>> 3;
        if (low - high < width) begin
          jd_servo_model::event_t g;
          g.cycle = ((low + longint'(des_latency)) >>> 3) + 2;
          g.name = "glitch";
          front_events.push_back(g);
        end else begin
          jd_servo_model::value_t v;
          longint q = (port + width - 1) >>> 3;
          v.cycle = (c + 9 > q + 3) ? c + 9 : q + 3;
          v.value = longint'(model.time_at(c) - model.time_at(0) + jd_servo_model::tu_t'(high - 8 * c) *
                             (model.addend >>> 3));
          expected_ts.push_back(v);
          expected_arrival.push_back(c);
        end
      end
      match_timestamps();

      if (bus.sched_events.launch_skipped) launch_skips++;

      // Decode launch edges at the pin
      if (bus.launch_word != '0 || launch_last) begin
        for (int j = 0; j < SerBins; j++) begin
          if (bus.launch_word[j] && !launch_last)
            launch_pin.push_back(model.time_at(cycle) + jd_servo_model::tu_t'(j + int'(ser_latency)) *
                                 (model.addend >>> 3));
          launch_last = bus.launch_word[j];
        end
      end
    endfunction

    // Compare observed timestamps with the plant's, oldest first
    function void match_timestamps();
      while (expected_ts.size() > 0 && ts_cycles.size() > model_ts_next) begin
        jd_servo_model::value_t v = expected_ts.pop_front();
        longint c = expected_arrival.pop_front();
        longint seen = longint'(tai_to_tu(ts_values[model_ts_next]) - model.time_at(0));
        check(ts_cycles[model_ts_next] == v.cycle && seen == v.value,
              $sformatf("timestamp in cycle %0d of %0d tu, expected cycle %0d and %0d tu (edge word %0d)",
                        ts_cycles[model_ts_next], seen, v.cycle, v.value, c));
        model_ts_next++;
        ts_checked++;
      end
    endfunction

    function void sort_events(ref jd_servo_model::event_t list[$]);
      list.sort() with ($sformatf("%016d %s", item.cycle, item.name));
    endfunction

    // Compare two timed lists and report the first differences
    function void compare_lists(string what, jd_servo_model::event_t expected[$],
                                jd_servo_model::event_t seen[$]);
      int shown = 0;
      int n = expected.size() > seen.size() ? expected.size() : seen.size();
      for (int i = 0; i < n; i++) begin
        string e = i < expected.size() ? $sformatf("%0d %s", expected[i].cycle, expected[i].name) : "none";
        string s = i < seen.size() ? $sformatf("%0d %s", seen[i].cycle, seen[i].name) : "none";
        if (e != s) begin
          check(0, $sformatf("%s %0d: seen %s, expected %s", what, i, s, e));
          if (++shown >= 6) break;
        end
      end
      $display("[%0d] model: %0d %s compared", bus.cycle, n, what);
    endfunction

    // Compare everything the model predicted with what the servo did
    function void compare_model();
      jd_servo_model::event_t expected[$];
      jd_servo_model::event_t seen[$];
      if (!model_on) return;
      check(ts_checked > 0 || test_name == "plant", "no timestamp checked against the plant");
      $display("[%0d] model: %0d timestamps checked against the plant", bus.cycle, ts_checked);

      // Events
      expected = model.events;
      foreach (front_events[i]) expected.push_back(front_events[i]);
      sort_events(expected);
      seen = seen_events;
      sort_events(seen);
      compare_lists("events", expected, seen);

      // Flags
      compare_lists("flag changes", model.flags, seen_flags);

      // DAC frames, by start cycle
      model.resolve_dac(bus.cycle);
      expected.delete();
      seen.delete();
      foreach (model.dac_words[i]) begin
        jd_servo_model::event_t ev;
        ev.cycle = model.dac_words[i].cycle;
        ev.name = $sformatf("0x%05h", model.dac_words[i].value);
        expected.push_back(ev);
      end
      foreach (plant.dac_words[i]) begin
        jd_servo_model::event_t ev;
        ev.cycle = plant.dac_starts[i] - 1;
        ev.name = $sformatf("0x%05h", plant.dac_words[i]);
        seen.push_back(ev);
      end
      compare_lists("DAC frames", expected, seen);
      check(model.last_dac == plant.vcxo.dac,
            $sformatf("DAC holds 0x%05h, model 0x%05h", plant.vcxo.dac, model.last_dac));

      // Servo steps
      expected.delete();
      seen.delete();
      foreach (model.steps[i]) begin
        jd_servo_model::event_t ev;
        ev.cycle = model.steps[i].cycle;
        ev.name = $sformatf("%0d", model.steps[i].value);
        expected.push_back(ev);
      end
      foreach (servo_steps[i]) begin
        jd_servo_model::event_t ev;
        ev.cycle = servo_step_cycles[i];
        ev.name = $sformatf("%0d", longint'(step_to_tu(servo_steps[i])));
        seen.push_back(ev);
      end
      compare_lists("servo steps", expected, seen);
    endfunction
