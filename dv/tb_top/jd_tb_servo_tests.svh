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
    localparam int unsigned StatusHoldover = 5;
    localparam int unsigned StatusRefLost = 6;
    localparam int unsigned IrqLockGained = 20;

    // Servo interrupt bits
    localparam int unsigned IrqRefLoss = 15;
    localparam int unsigned IrqGlitch = 16;
    localparam int unsigned IrqDoubled = 17;
    localparam int unsigned IrqMissing = 18;
    localparam int unsigned IrqOutside = 19;
    localparam int unsigned IrqLockLost = 21;
    localparam int unsigned IrqTsNew = 24;
    localparam int unsigned IrqRefReturn = 25;

    jd_servo_model servo;
    int servo_edge;
    longint servo_steps_seen;

    // Front end over the plant's finished pulses: accepted edges with their arrival, and the next pulse to take
    longint front_bins[$];
    longint front_arrivals[$];
    int front_next;
    longint front_free_word;

    // Closed-loop timing plant, which drives the reference port whenever it exists
    jd_servo_plant plant;
    real plant_offset_ppm;
    real plant_phase_ns;
    longint irq_rise_cycle = -1;
    bit irq_last;
    int unsigned counter_checks;
    int unsigned counter_races;

    // Reference pulse width at the plant's pin, 64 bins
    localparam real PlantWidthNs = 15.0;

    // Cycles from the launch decision to the launch word. A launch decided before a DISARM in cycle d can still
    // leave in d + 1 but never later, so the decision is two cycles ahead.
    localparam longint LaunchDecisionLead = 2;

    // Longest DAC frame, 50 half periods of 256 cycles
    localparam longint DacFrameWait = 12_900;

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

    // Pin bin of edge k of the bench's reference source, or -1 while it is off
    function longint servo_edge_bin(int k);
      if (!env.pps_ref.enabled) return -1;
      return longint'($ceil(env.pps_ref.first_edge + real'(k) * env.pps_ref.interval_bins));
    endfunction

    // Take the pins of a cycle that ended and return the plant's reference word of the next cycle
    function logic [SerBins-1:0] plant_tick(longint cycle, logic sclk, logic sync_n, logic sdin,
                                            logic [SerBins-1:0] pps_out, logic irq);
      if (irq === 1'b1 && !irq_last && irq_rise_cycle < 0) irq_rise_cycle = cycle;
      irq_last = (irq === 1'b1);
      return plant.tick(cycle, sclk, sync_n, sdin, pps_out);
    endfunction

    // Build the plant with its VCXO offset and the first reference edge at a pin position
    function void plant_start(real first_edge_position);
      jd_servo_plant p;
      jd_rng draw = new(seed + 101);
      string offset_arg;
      real walk_ppb;
      if (!$value$plusargs("offset=%s", offset_arg)) offset_arg = "random";
      case (offset_arg)
        "max": plant_offset_ppm = 2.0;
        "min": plant_offset_ppm = -2.0;
        "zero": plant_offset_ppm = 0.0;
        default: plant_offset_ppm = -2.0 + 4.0 * draw.uniform();
      endcase
      if (!$value$plusargs("walk_ppb=%f", walk_ppb)) walk_ppb = 0.05;
      p = new(seed + 11, plant_offset_ppm * 1.0e-6, jd_servo_model::DacSlope, jd_servo_model::DacCenter,
              walk_ppb * 1.0e-9, 0.0, real'(ref_interval_ns), PlantWidthNs, des_latency, ser_latency);
      plant_phase_ns = p.vcxo.true_at(first_edge_position);
      p.ref_pps.phase_ns = plant_phase_ns;
      $display("[%0d] plant: offset %0.4f ppm, walk %0.3f ppb per interval, first reference edge at %0.3f ns",
               env.cycle, plant_offset_ppm, walk_ppb, plant_phase_ns);
      plant = p;
    endfunction

    // Reference intervals from the plant's first reference edge to a cycle
    function real plant_intervals(longint cycle);
      return (plant.vcxo.true_at(real'(8 * cycle)) - plant_phase_ns) / real'(ref_interval_ns);
    endfunction

    // Take the plant's finished pulses through the glitch filter: an accepted pulse gives a timestamp, a short
    // one a glitch event. A pulse that starts in the front end's dead time is not predicted and fails the run.
    function void plant_front(longint upto);
      longint width = servo.regs.glitch_min > 0 ? longint'(servo.regs.glitch_min) : 1;
      while (front_next < plant.ref_pps.done_high.size()) begin
        longint high = plant.ref_pps.done_high[front_next];
        longint low = plant.ref_pps.done_low[front_next];
        longint port = high + longint'(des_latency);
        longint c = port >>> 3;
        longint e = (low + longint'(des_latency)) >>> 3;
        front_next++;
        check(c >= front_free_word, $sformatf("reference pulse at pin bin %0d starts in the front end's dead time", high));
        if (low - high < width) begin
          servo.raise(e + 2, "glitch");
          front_free_word = (c + 8 > e + 2) ? c + 8 : e + 2;
        end else begin
          longint q = (port + width - 1) >>> 3;
          front_bins.push_back(high);
          front_arrivals.push_back((c + 9 > q + 3) ? c + 9 : q + 3);
          front_free_word = (c + 8 > q + 2) ? c + 8 : q + 2;
        end
        if (front_free_word <= e) front_free_word = e + 1;
      end

      // A pulse still high must not have a timestamp due yet
      if (plant.ref_pps.head_valid && ((plant.ref_pps.first_high + longint'(des_latency)) >>> 3) + 9 <= upto)
        check(0, $sformatf("reference pulse at pin bin %0d not finished at its arrival", plant.ref_pps.first_high));
    endfunction

    // Run the model over every edge and interval end up to a cycle, in cycle order
    function void servo_predict(longint upto);
      if (plant != null) plant_front(upto);
      forever begin
        longint bin;
        longint arrival;
        if (plant != null) begin
          bin = servo_edge < front_bins.size() ? front_bins[servo_edge] : -1;
          arrival = bin < 0 ? -1 : front_arrivals[servo_edge];
        end else begin
          bin = servo_edge_bin(servo_edge);
          arrival = bin < 0 ? -1 : ((bin + longint'(des_latency)) >>> 3) + 9;
        end
        if (servo.next_end >= 0 && servo.next_end <= upto && (arrival < 0 || servo.next_end <= arrival)) begin
          servo.interval_end(servo.next_end);
        end else if (arrival >= 0 && arrival <= upto) begin
          longint c = (bin + longint'(des_latency)) >>> 3;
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

    // Header flags (locked in bit 0) that the model puts on the servo status in a cycle
    function int servo_flags_at(longint cycle);
      int value = 0;
      foreach (servo.flags[i]) begin
        string name = servo.flags[i].name;
        if (servo.flags[i].cycle > cycle) break;
        value = (name[0] == "1" ? 1 : 0) + (name[1] == "1" ? 2 : 0) + (name[2] == "1" ? 4 : 0);
      end
      return value;
    endfunction

    // Port cycle of the launch word whose edge has a trace's header time at the pin, searched from a launch on,
    // or -1 when no launch has it
    function longint launch_word_cycle(jd_trace tr, ref int unsigned from);
      longint header_ns = longint'(tr.sec) * 1_000_000_000 + longint'(tr.ns);
      for (int unsigned i = from; i < env.launch_pin.rises.size(); i++) begin
        longint rise = env.launch_pin.rises[i];
        longint c = (rise - longint'(env.ser_latency)) >>> 3;
        jd_servo_model::tu_t pin = servo.time_at(c) + jd_servo_model::tu_t'(rise - 8 * c) * (servo.addend >>> 3);
        if (longint'(pin >>> 32) == header_ns) begin
          from = i + 1;
          return c;
        end
      end
      return -1;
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

    // Compare the servo counters with the model's events, skipping a counter whose event falls within the reads
    task servo_check_counters();
      longint unsigned start = env.cycle;
      logic [31:0] value[8];
      for (int i = 0; i < 8; i++) reg_read(ServoCounterRegs[i], value[i]);
      servo_predict(longint'(env.cycle));
      for (int i = 0; i < 8; i++) begin
        int count_before = servo_events_before(ServoCounterEvents[i], longint'(start) - 8);
        int count_after = servo_events_before(ServoCounterEvents[i], longint'(env.cycle));
        if (count_before != count_after) begin
          counter_races++;
          continue;
        end
        check(value[i] == 32'(count_after),
              $sformatf("counter %s reads %0d, model %0d", ServoCounterEvents[i], value[i], count_after));
      end
      counter_checks++;
    endtask

    // Compare header flags of every trace and the servo counters with the model. The launch descriptor takes the
    // flags in the launch decision cycle.
    task servo_check(int unsigned first_trace, output int unsigned locked_traces);
      int checked = 0;
      int unsigned next_launch = arm_launch;
      longint closest = -1;
      locked_traces = 0;
      for (int i = int'(first_trace); i < env.sink.traces.size(); i++) begin
        jd_trace tr = env.sink.traces[i];
        longint cycle = launch_word_cycle(tr, next_launch);
        int expected;
        if (tr.flags[2:0] == 3'b001) locked_traces++;
        if (cycle < 0) begin
          check(0, $sformatf("trace %0d: no launch edge at the pin at its header time %0d s %0d ns", tr.pulse_index,
                             tr.sec, tr.ns));
          continue;
        end
        expected = servo_flags_at(cycle - LaunchDecisionLead);
        checked++;
        foreach (servo.flags[f]) begin
          longint distance = servo.flags[f].cycle - (cycle - LaunchDecisionLead);
          if (distance < 0) distance = -distance;
          if (closest < 0 || distance < closest) closest = distance;
        end
        check(tr.flags[2:0] == 3'(expected), $sformatf("trace %0d launched in cycle %0d: flags %03b, expected %03b",
                                                         tr.pulse_index, cycle, tr.flags[2:0], 3'(expected)));
      end
      $display("[%0d] servo: header flags of %0d traces checked against the model, %0d locked, closest flag change %0d cycles from a launch decision",
               env.cycle, checked, locked_traces, closest);
      check(checked > 0, "no trace header checked");
      servo_check_counters();
      $display("[%0d] servo: counters compared with the model %0d times, %0d reads skipped next to an event",
               env.cycle, counter_checks, counter_races);
    endtask

    // Compare the DAC frames decoded at the plant with the model's loop words, by request cycle
    function void plant_check_dac();
      int shown = 0;
      int count = servo.dac_words.size() > plant.dac_words.size() ? servo.dac_words.size() : plant.dac_words.size();
      check(plant.dac_rx.bad_frames == 0, $sformatf("%0d malformed DAC frames", plant.dac_rx.bad_frames));
      for (int i = 0; i < count && shown < 6; i++) begin
        string expected = i < servo.dac_words.size() ?
            $sformatf("0x%05h in cycle %0d", servo.dac_words[i].value, servo.dac_words[i].cycle) : "none";
        string seen = i < plant.dac_words.size() ?
            $sformatf("0x%05h in cycle %0d", plant.dac_words[i], plant.dac_starts[i] - 1) : "none";
        if (expected != seen) begin
          check(0, $sformatf("DAC frame %0d: seen %s, expected %s", i, seen, expected));
          shown++;
        end
      end
      if (servo.dac_words.size() > 0)
        check(longint'(plant.vcxo.dac) == servo.dac_words[servo.dac_words.size()-1].value,
              $sformatf("DAC holds 0x%05h, model 0x%05h", plant.vcxo.dac,
                        servo.dac_words[servo.dac_words.size()-1].value));
      $display("[%0d] servo: %0d DAC frames compared with the model, VCXO at %0.4f ppm", env.cycle, count,
               plant.vcxo.freq * 1.0e6);
    endfunction

    // Time error of the output PPS at the pin over a window of intervals after a cycle
    function void plant_time_error(longint after_cycle, int count, output real rms_ps, output real peak_ps,
                                   output int edges);
      real sum_sq = 0.0;
      real after_true = plant.vcxo.true_at(real'(8 * after_cycle));
      int first_index = -1;
      peak_ps = 0.0;
      edges = 0;
      for (int i = 0; i < plant.meter.error_ps.size() && edges < count; i++) begin
        real err = plant.meter.error_ps[i];
        if (plant.ref_pps.nominal(plant.meter.edge_index[i]) <= after_true) continue;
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
    endfunction

    // Drive the converters near and at full scale, changing the level every interval
    function void fullscale_level(int interval);
      case (interval % 4)
        0: begin
          env.synth.simple = 1;
          env.synth.rms_codes = 8000.0;
        end
        1: begin
          env.synth.simple = 1;
          env.synth.rms_codes = 8191.0;
        end
        2: begin
          env.synth.simple = 1;
          env.synth.rms_codes = 9000.0;
        end
        default: begin
          env.synth.simple = 0;
          env.synth.rms_codes = 4000.0;
        end
      endcase
    endfunction

    // Loop lock through the closed-loop plant with traces flowing, header flags and servo counters against the model
    task test_servo_lock();
      bit with_loss = $test$plusargs("servo_loss");
      bit whole_steps = $test$plusargs("whole_steps");
      bit fullscale = $test$plusargs("fullscale");
      bit cold_loss = $test$plusargs("cold_loss");
      bit saw_ref_lost = 0;
      jd_pulse_cfg cfg = base_cfg();
      servo_regs_t regs;
      longint t0_sec, t0_ns;
      longint unsigned first_edge_cycle;
      longint unsigned lock_cycle = 0;
      longint window_start;
      longint unsigned interval_cycles = longint'(real'(ref_interval_ns) / 1.875);
      int unsigned locked_traces;
      int unsigned first_trace;
      int unsigned ovr_traces = 0;
      int window;
      int edges;
      int intervals_run = 0;
      real lock_intervals = -1.0;
      real rms_ps;
      real peak_ps;
      logic [31:0] status;
      if (!$value$plusargs("window=%d", window)) window = 0;
      if (!$value$plusargs("period=%d", cfg.period_ns)) cfg.period_ns = 16000;
      if (!$value$plusargs("win_length=%d", cfg.win_length)) cfg.win_length = 1024;
      void'($value$plusargs("fade_thresh=%h", cfg.fade_thresh));

      // Send zero converter codes unless full scale is asked for, because only headers are checked and the
      // synthesizer costs time
      if (fullscale) begin
        env.synth.gate_bins = cfg.gate_bins;
        env.synth.fiber_bins = fiber_of_bin(cfg, cfg.win_length) + 1024;
        env.synth.build();
        env.record_adc = 1;
        fullscale_level(0);
      end else begin
        env.adc.source = jd_converter::SRC_ZERO;
      end
      env.mem.add_region(40'(cfg.state_base), 16 * longint'(cfg.win_length));
      reset_block(8);
      if (fullscale) load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      servo_setup(regs);
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      first_trace = env.sink.traces.size();
      reg_write(RegIrqEnable, 32'h1 << IrqLockGained);

      // Start the model and the loop, with the plant's first reference edge a little later
      servo = new();
      servo.configure(regs, ref_interval_ns, jd_servo_model::tu_t'(64'h1_E000_0000));
      servo.calibrate(longint'(cycle_ref), jd_servo_model::tu_t'(time_ref));
      reg_write(RegServoCtrl, 32'h1);
      servo_predict(longint'(env.apb.done_cycle) - 1);
      servo.activate(longint'(env.apb.done_cycle));
      first_edge_cycle = env.cycle + 2000;
      plant_start(real'(8 * first_edge_cycle) + 0.37);
      $display("[%0d] servo: loop on, first reference edge in cycle %0d, interval %0d ns", env.cycle,
               first_edge_cycle, ref_interval_ns);

      // Start without a reference, which the loop must declare lost after LOSS_COUNT intervals
      if (cold_loss) begin
        plant.ref_pps.lost_from = 0;
        plant.ref_pps.lost_to = int'(regs.loss_count) + 1;
        $display("[%0d] servo: reference edges 0 to %0d dropped", env.cycle, plant.ref_pps.lost_to);
      end

      // Wait for lock, at most 30 intervals after the first edge
      for (int i = 0; i < 31 && lock_cycle == 0; i++) begin
        if (fullscale) fullscale_level(intervals_run);
        servo_wait(interval_cycles);
        intervals_run++;
        servo_check_counters();
        reg_read(RegStatus, status);
        if (status[StatusLocked]) lock_cycle = env.cycle;
        if (status[StatusHoldover] && status[StatusRefLost]) saw_ref_lost = 1;
        $display("[%0d] servo: %0d intervals, STATUS 0x%03h, %0d traces, DAC 0x%05h", env.cycle, i + 1, status,
                 env.sink.traces.size(), plant.vcxo.dac);
        $fflush();
      end
      check(lock_cycle != 0, "STATUS.LOCKED not set within 30 reference intervals");
      check(irq_rise_cycle >= 0, "irq_o did not rise for LOCK_GAINED");
      if (irq_rise_cycle >= 0) begin
        longint model_lock = -1;
        foreach (servo.flags[i]) if (servo.flags[i].name == "100" && model_lock < 0) model_lock = servo.flags[i].cycle;
        lock_intervals = plant_intervals(irq_rise_cycle);
        check(model_lock >= 0 && irq_rise_cycle >= model_lock && irq_rise_cycle <= model_lock + 8,
              $sformatf("irq_o rose for LOCK_GAINED in cycle %0d, model locks in cycle %0d", irq_rise_cycle,
                        model_lock));
        check(lock_intervals <= 30.0, $sformatf("lock after %0.2f intervals, target 30", lock_intervals));
      end

      // The loss without a reference: flags, counter and the held word of the DAC before the first edge
      if (cold_loss) begin
        logic [31:0] losses;
        reg_read(RegCntRefLoss, losses);
        check(saw_ref_lost, "STATUS never showed HOLDOVER and REF_LOST before lock");
        check(losses == 32'd1, $sformatf("CNT_REF_LOSS %0d before lock, expected 1", losses));
        check(servo_events_before("ref_loss", longint'(env.cycle)) == 1, "the model loses the reference other than once");
        check(plant.dac_words.size() > 0 && plant.dac_words[0] == 20'h80000,
              $sformatf("first DAC frame 0x%05h, expected the held word 0x80000", plant.dac_words.size() > 0 ?
                        plant.dac_words[0] : 20'h0));
      end

      // Step by -1 s and back by +1 s through CMD.STEP while locked. The steps keep the phase within the
      // interval, so the model, told of each step at its cycle J, predicts every later DAC word as before.
      if (whole_steps) begin
        longint seconds[2] = '{-1, 1};
        foreach (seconds[i]) begin
          longint access, effect;
          servo_wait(2 * interval_cycles);
          reg_write(RegStepSecLo, 32'(seconds[i]));
          reg_write(RegStepSecHi, 32'(seconds[i] >>> 32) & 32'hFFFF);
          reg_write(RegStepNs, 32'h0);
          reg_write(RegStepFrac, 32'h0);
          reg_write(RegCmd, 32'h1 << CmdStep);
          access = longint'(env.apb.done_cycle) - 1;
          effect = access + 65;
          check(servo.steps.size() == 0 || servo.steps[servo.steps.size()-1].cycle + 64 < access,
                "a servo step is in progress at the software step");
          while (longint'(env.cycle) <= effect) wait_cycles(16);
          servo_predict(effect - 1);
          servo.apply_step(effect, jd_servo_model::tu_t'(seconds[i]) * jd_servo_model::tu_t'(1_000_000_000) *
                           jd_servo_model::NsTu);
          reg_read(RegStatus, status);
          check(status[StatusLocked], $sformatf("STATUS.LOCKED clear after a step of %0d s", seconds[i]));

          // Read the time through APB and compare it with the model's stepped time
          begin
            logic [31:0] lo, hi, nsv, frac;
            longint at;
            jd_servo_model::tu_t value, expected;

            // Seconds wrap modulo 2^48, which the step of -1 s reaches this early after reset
            jd_servo_model::tu_t wrap = (jd_servo_model::tu_t'(1) <<< 48) * jd_servo_model::tu_t'(1_000_000_000) *
                jd_servo_model::NsTu;
            reg_read(RegTimeSecLo, lo);
            at = longint'(env.apb.done_cycle) - 2;
            reg_read(RegTimeSecHi, hi);
            reg_read(RegTimeNs, nsv);
            reg_read(RegTimeFrac, frac);
            value = jd_servo_model::tu_t'({hi[15:0], lo}) * jd_servo_model::tu_t'(1_000_000_000) *
                jd_servo_model::NsTu + jd_servo_model::tu_t'(nsv[29:0]) * jd_servo_model::NsTu +
                jd_servo_model::tu_t'(frac);
            expected = servo.time_at(at) % wrap;
            if (expected < 0) expected += wrap;
            check(value == expected, $sformatf("time %0d s %0d ns after the step of %0d s, model %0d ns modulo 2^48 s",
                                               {hi[15:0], lo}, nsv[29:0], seconds[i], servo.time_at(at) >>> 32));
          end
          $display("[%0d] servo: software step of %0d s in cycle %0d, STATUS 0x%03h, DAC 0x%05h", env.cycle,
                   seconds[i], effect, status, plant.vcxo.dac);
        end
        for (int i = 0; i < 4; i++) begin
          servo_wait(interval_cycles);
          servo_check_counters();
        end
      end

      // Lose the reference for five intervals and bring it back
      if (with_loss) begin
        servo_wait(2 * interval_cycles);
        plant.ref_pps.lost_from = plant.ref_pps.next_index;
        plant.ref_pps.lost_to = plant.ref_pps.next_index + 4;
        $display("[%0d] servo: reference edges %0d to %0d dropped", env.cycle, plant.ref_pps.lost_from,
                 plant.ref_pps.lost_to);
        for (int i = 0; i < 20; i++) begin
          servo_wait(interval_cycles);
          servo_check_counters();
        end
      end

      // Measure the time error over the window that follows, or wait two intervals without a window
      window_start = with_loss ? longint'(env.cycle) : irq_rise_cycle;
      for (int i = 0; i < window + 2; i++) begin
        if (fullscale) fullscale_level(intervals_run);
        servo_wait(interval_cycles);
        intervals_run++;
        servo_check_counters();
        if ((i + 1) % 10 == 0 || i + 1 == window + 2)
          $display("[%0d] servo: tracking %0d of %0d intervals, %0d traces, DAC 0x%05h, last PPS error %0.1f ps",
                   env.cycle, i + 1, window + 2, env.sink.traces.size(), plant.vcxo.dac,
                   plant.meter.error_ps.size() > 0 ? plant.meter.error_ps[plant.meter.error_ps.size()-1] : 0.0);
        $fflush();
      end
      $display("RESULT top-level lock %0.2f intervals (target 30), offset %0.4f ppm, interval %0d ns",
               lock_intervals, plant_offset_ppm, ref_interval_ns);
      if (window > 0) begin
        plant_time_error(window_start, window, rms_ps, peak_ps, edges);
        $display("RESULT top-level time error %0.1f ps RMS (target 150), %0.1f ps peak (target 500) over %0d intervals",
                 rms_ps, peak_ps, edges);
        check(edges == window, $sformatf("%0d output PPS edges measured after lock, expected %0d", edges, window));
        if (ref_interval_ns == 1_000_000) begin
          check(rms_ps < 150.0, $sformatf("time error %0.1f ps RMS, target below 150", rms_ps));
          check(peak_ps < 500.0, $sformatf("time error %0.1f ps peak, target below 500", peak_ps));
        end
      end

      // With a clean reference the lock holds and one step is made
      if (!with_loss) begin
        check(servo_events_before("lock_lost", longint'(env.cycle)) == 0, "the model loses lock on a clean reference");
        check(servo.steps.size() == 1, $sformatf("%0d servo steps in the model, expected one", servo.steps.size()));
      end
      servo_predict(longint'(env.cycle));
      servo_check(first_trace, locked_traces);

      // Switch the loop off, which also settles the model's DAC queue, and let a started frame finish
      reg_write(RegServoCtrl, 32'h0);
      servo_predict(longint'(env.apb.done_cycle) - 1);
      servo.deactivate(longint'(env.apb.done_cycle));
      $display("[%0d] servo: loop off", env.cycle);
      servo_wait(DacFrameWait);
      servo_check_counters();
      plant_check_dac();
      check(locked_traces > 0, "no trace header carries the locked flag");
      if (fullscale) begin
        for (int i = int'(first_trace); i < env.sink.traces.size(); i++) if (env.sink.traces[i].ovr > 0) ovr_traces++;
        $display("[%0d] servo: %0d traces report overrange bins", env.cycle, ovr_traces);
        check(ovr_traces > 0, "no trace reports overrange with the converters driven past full scale");
      end
      begin
        logic [31:0] irq_status;
        reg_read(RegIrqStatus, irq_status);
        check(irq_status[IrqLockGained], "LOCK_GAINED interrupt not set");
        if (cold_loss) check(irq_status[IrqRefLoss], "REF_LOSS interrupt not set after the loss without a reference");
      end
      drain();

      // Compare the pulses launched before lock with the model, because the scoreboard expects clear lock flags.
      // Stop early at a grid point that the loop's time step skipped.
      if (fullscale) begin
        int unsigned pulses = 0;
        foreach (servo.steps[i]) begin
          step_cycle.push_back(servo.steps[i].cycle + 64);
          step_tu.push_back(servo.steps[i].value);
        end
        while (arm_trace + pulses < env.sink.traces.size() && arm_launch + pulses < env.launch_pin.rises.size() &&
               env.sink.traces[arm_trace + pulses].pulse_index == 48'(pulses) &&
               servo_flags_at(((env.launch_pin.rises[arm_launch + pulses] - longint'(env.ser_latency)) >>> 3) -
                              LaunchDecisionLead) == 0)
          pulses++;
        $display("[%0d] servo: the first %0d pulses, launched before lock, compared with the model", env.cycle, pulses);
        check(longint'(pulses) * longint'(cfg.period_ns) >= 4 * ref_interval_ns,
              $sformatf("the %0d pulses before lock do not span the four converter levels", pulses));
        check_run(cfg, pulses, $test$plusargs("phase_target"));
      end
      foreach (servo.trace[i]) if (i < 40) $display("%s", servo.trace[i]);
    endtask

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
