// Mode change, DAC_AMP change and COMP_SHIFT range tests

    // Shortest whole-ns period that APPLY takes for a set, by the period check and the window check of its mode
    static function int unsigned shortest_period(jd_pulse_cfg cfg);
      longint span = cfg.chirp ? longint'(cfg.win_length + cfg.comp_bins + 512) : longint'(cfg.win_length);
      longint period = ((longint'(cfg.win_offset) + 4 * span + 4) * 15 + 15) / 16;
      if (period < 10000) period = 10000;
      if (period < longint'(cfg.round_trip_ns)) period = longint'(cfg.round_trip_ns);
      return int'(period);
    endfunction

    // Set of an APPLY list in force for pulse k, each set listed with the first pulse that uses it
    static function jd_pulse_cfg cfg_in_force(int unsigned k, ref int unsigned cfg_from[$],
                                              ref jd_pulse_cfg cfg_list[$]);
      jd_pulse_cfg now = cfg_list[0];
      foreach (cfg_from[i]) if (k >= cfg_from[i]) now = cfg_list[i];
      return now;
    endfunction

    // Waveforms of the launches since the arming, each with the set of its pulse
    function void launch_waves(ref jd_pulse_cfg cfg_of[$], input int unsigned count, ref dac_pulse_t waves[$]);
      for (int unsigned k = 0; k < count; k++) begin
        jd_pulse_cfg pcfg = cfg_of[k < cfg_of.size() ? k : cfg_of.size() - 1];
        longint pin = env.launch_pin.rises[arm_launch + k];
        dac_pulse_t pulse;
        void'(env.front.note_launch(pcfg, pin - longint'(ser_latency)));
        pulse.wave = jd_dac_model::launch(pcfg, pin, dac_latency);
        pulse.stop_cycle = NeverStops;
        waves.push_back(pulse);
      end
    endfunction

    // Largest DAC sample magnitude inside a waveform
    function int dac_peak_of(jd_dac_model::pulse_t wave);
      int peak = 0;
      for (longint c = wave.origin >>> 3; c <= (wave.origin + wave.length - 1) >>> 3; c++)
        for (int unsigned lane = 0; lane < AdcLanes; lane++) begin
          int sample = dac_sample(c, lane);
          if (!jd_dac_model::covers(wave, c, lane)) continue;
          if (sample < 0) sample = -sample;
          if (sample > peak) peak = sample;
        end
      return peak;
    endfunction

    // One run in one launch mode: the mode written with the block drained, the pulses against the model and the
    // DAC samples against the waveform
    task mode_segment(int unsigned m, jd_pulse_cfg cfg, int unsigned pulses);
      string what = $sformatf("segment %0d, %s mode", m, cfg.chirp ? "chirp" : "gate");
      jd_pulse_cfg cfg_of[$];
      dac_pulse_t waves[$];
      longint t0_sec, t0_ns;
      longint first;
      env.synth.chirp_bins = cfg.chirp ? cfg.chirp_bins : 0;
      reg_expect(RegStatus, 32'h1, 32'h1 | (32'h1 << StatusEnable));
      reg_write(RegLaunchMode, 32'(cfg.chirp));
      reg_expect(RegLaunchMode, 32'(cfg.chirp));
      reg_expect(RegStatus, 32'(cfg.chirp) << StatusLaunchMode, 32'h1 << StatusLaunchMode);
      write_shadow(cfg);
      first = longint'(env.cycle);
      enable_and_arm(20000, t0_sec, t0_ns);

      // Expect the other mode refused while enabled
      reg_write(RegLaunchMode, 32'(!cfg.chirp), 1);
      reg_expect(RegLaunchMode, 32'(cfg.chirp));
      disarm_after(pulses - 1, cfg);
      wait_traces(arm_trace + pulses, 64'(pulses + 3) * (64'(cfg.period_ns) * 8 / 15));
      drain();
      check(env.launch_pin.rises.size() == arm_launch + pulses,
            $sformatf("%s: %0d launches, expected %0d", what, env.launch_pin.rises.size() - arm_launch, pulses));

      // Compare the traces and records, the first pulse reinitialized
      cfg_of.push_back(cfg);
      check_pulses(cfg_of, pulses, 0, 0);
      for (int unsigned k = 0; k < pulses; k++) begin
        jd_trace tr = trace_of(k);
        if (tr == null) begin
          check(0, $sformatf("%s: trace %0d missing", what, k));
          continue;
        end
        check(tr.flags[3] == (k == 0), $sformatf("%s: trace %0d reinitialized flag %0d", what, k, tr.flags[3]));
        check(tr.chirp == cfg.header_chirp(), $sformatf("%s: trace %0d chirp header fields 0x%06h, expected 0x%06h",
                                                        what, k, tr.chirp, cfg.header_chirp()));
      end

      // Compare every DAC sample of the segment
      launch_waves(cfg_of, pulses, waves);
      check_dac(first, longint'(env.cycle) - 2, waves, what);
      check(dac_compared >= pulses * cfg.gate_width() / 4 - pulses,
            $sformatf("%s: too few DAC samples compared", what));
      report_scoreboard(what);
    endtask

    // Gate, chirp, gate and chirp again, each mode changed only with ENABLE 0 and STATUS.IDLE 1
    task test_chirp_mode_switch();
      jd_pulse_cfg chirp = chirp_cfg();
      jd_pulse_cfg gate;
      jd_synth::tone_t tone;
      bit modes[4] = '{0, 1, 0, 1};
      int unsigned pulses = 3;
      chirp.mf_set = 1;
      tone.position = fiber_of_bin(chirp, 500);
      tone.amplitude = 0.5;
      tone.cycles_per_pulse = 0.07;
      tone.phase = 0.3;
      env.synth.tones.push_back(tone);
      setup_chirp_scene(chirp, 1.0);
      reset_block(8);
      start_dac_log();

      // Load the gate's matched filter in set 0, the interpolator in set 1 and H once for both chirp segments
      load_coefficients(0, chirp.gate_bins, 1400.0 * 16.0 / real'(chirp.gate_bins));
      load_interpolator(1);
      load_chirp_reference(chirp);
      gate = chirp.copy();
      gate.chirp = 0;
      gate.mf_set = 0;

      // Lower the fading threshold of gate mode, whose echo on this scene is about a quarter of the chirp's
      gate.fade_thresh = 32'h0001_0000;
      write_latencies();
      reg_write(RegDacLatency, dac_latency);
      foreach (modes[m]) mode_segment(m, modes[m] ? chirp : gate, pulses);
      $display("[%0d] chirp_mode_switch: %0d segments of %0d pulses, %0d traces checked", env.cycle, $size(modes),
               pulses, env.sb.traces_checked);
    endtask

    // Two launches at the shortest period of the mode, the second with another DAC_AMP and CHIRP_F0 applied at
    // the first launch, every DAC sample of both against the float64 waveform
    task test_dac_amp_change();
      bit chirp_mode = $test$plusargs("chirp");
      string what = chirp_mode ? "chirp mode" : "gate mode";
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg next, shorter;
      jd_pulse_cfg cfg_of[$];
      dac_pulse_t waves[$];
      logic [31:0] status;
      longint first;
      cfg.win_length = 2560;
      cfg.trace_count = cfg.win_length;
      cfg.dac_amp = 8191;
      cfg.chirp_f0 = -32'sh1000_0000;
      cfg.chirp_rate = 32'sh0400_0000;
      if (chirp_mode) begin
        cfg.chirp = 1;
        cfg.chirp_bins = 512;
        cfg.comp_bins = 64;
      end else begin
        cfg.gate_bins = 854;
      end
      cfg.period_ns = shortest_period(cfg);
      next = cfg.copy();
      next.dac_amp = 1000;
      next.chirp_f0 = -32'sh0C00_0000;
      shorter = cfg.copy();
      shorter.period_ns--;
      check(jd_apply_rules::reasons(cfg) == 0 && jd_apply_rules::reasons(next) == 0,
            "the sets of the two pulses break an APPLY check");
      check(jd_apply_rules::reasons(shorter) != 0, "a period 1 ns shorter passes every APPLY check");
      $display("%s: shortest period %0d ns for window %0d bins at offset %0d, %s check binding, pulse of %0d bins",
               what, cfg.period_ns, cfg.win_length, cfg.win_offset,
               jd_apply_rules::reasons(shorter) == jd_apply_rules::ReasonPeriod ? "period" : "window",
               cfg.gate_width());
      wave_start(cfg, chirp_mode ? 0 : -1, -1, 20000);
      first = dac_log_first;

      // Apply the second set before launch 0, which captures it for pulse 1
      check(env.launch_pin.rises.size() == arm_launch, "launch 0 left before the second set was written");
      reg_write(RegDacAmp, next.dac_amp);
      reg_write(RegChirpF0, next.chirp_f0);
      reg_write(RegCmd, 32'h1 << CmdApply);
      check(env.launch_pin.rises.size() == arm_launch, "launch 0 left before APPLY was written");
      reg_poll(RegStatus, 32'h1 << StatusApplyPending, 0, 40_000, "APPLY capture");
      wait_cycles(40);
      check(env.launch_pin.rises.size() == arm_launch + 1,
            $sformatf("APPLY captured with %0d launches since the arming, expected at launch 0",
                      env.launch_pin.rises.size() - arm_launch));
      reg_read(RegApplyStatus, status);
      check(status[1:0] == 2'b01, $sformatf("APPLY of the second set: APPLY_STATUS 0x%08h", status));

      // Stop after launch 1 and let its samples leave
      wait_launch(1);
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      wait_cycles(cfg.gate_width() / 8 + 400);
      check(env.launch_pin.rises.size() == arm_launch + 2,
            $sformatf("%0d launches since the arming, expected 2", env.launch_pin.rises.size() - arm_launch));

      // Check both edges on the grid, then every sample
      cfg_of.push_back(cfg);
      cfg_of.push_back(next);
      for (int unsigned k = 0; k < 2 && arm_launch + k < env.launch_pin.rises.size(); k++) begin
        longint pin = env.launch_pin.rises[arm_launch + k];
        check(pin == grid_pin(k, cfg), $sformatf("launch %0d at pin position %0d, the grid gives %0d", k, pin,
                                                 grid_pin(k, cfg)));
        check(env.launch_pin.pulses[arm_launch + k].fall - pin == longint'(cfg.gate_width()),
              $sformatf("launch %0d: gate %0d bins at the pin, expected %0d", k,
                        env.launch_pin.pulses[arm_launch + k].fall - pin, cfg.gate_width()));
      end
      if (env.launch_pin.rises.size() >= arm_launch + 2) begin
        launch_waves(cfg_of, 2, waves);
        check_dac(first, longint'(env.cycle) - 2, waves, what);
        check(dac_compared >= 2 * (cfg.gate_width() / 4) - 2, "too few DAC samples compared");
        foreach (waves[k])
          $display("[%0d] pulse %0d: DAC_AMP %0d, CHIRP_F0 0x%08h, largest DAC sample %0d", env.cycle, k,
                   waves[k].wave.amp, waves[k].wave.f0, dac_peak_of(waves[k].wave));
        $display("[%0d] launch 1 %0d bins after launch 0, launch 0's gate word in cycle %0d and its DAC samples in cycles %0d to %0d",
                 env.cycle, env.launch_pin.rises[arm_launch + 1] - env.launch_pin.rises[arm_launch],
                 launch_cycle_of(env.launch_pin.rises[arm_launch]), waves[0].wave.origin >>> 3,
                 (waves[0].wave.origin + waves[0].wave.length - 1) >>> 3);
      end
      drain();

      // Expect an ARM with a period 1 ns shorter refused for the check that binds
      reg_write(RegCtrl, 32'h1);
      reg_write(RegPeriodNs, shorter.period_ns);
      reg_write(RegIrqStatus, 32'hFFFF_FFFF);
      reg_write(RegCmd, 32'h1 << CmdArm);
      wait_cycles(30);
      reg_read(RegApplyStatus, status);
      check(status[9:8] == 2'b10 && status[15:12] == 4'(jd_apply_rules::reasons(shorter)),
            $sformatf("ARM at %0d ns: APPLY_STATUS 0x%08h, expected refused with reasons %b", shorter.period_ns,
                      status, 4'(jd_apply_rules::reasons(shorter))));
      reg_expect(RegIrqStatus, 32'h1 << IrqArmRefused, 32'h1 << IrqArmRefused);
      reg_expect(RegStatus, 32'h0, 32'h1 << StatusArmed);
      $display("[%0d] ARM at %0d ns refused, APPLY_STATUS 0x%08h", env.cycle, shorter.period_ns, status);
      drain();
    endtask

    // APPLY in chirp mode at the COMP_SHIFT below the compressor's error bound, refused, and at the lowest in it,
    // taken, with every pulse against the model of the set in force
    task test_chirp_comp_shift();
      jd_pulse_cfg cfg = chirp_cfg();
      jd_pulse_cfg below, lowest;
      jd_pulse_cfg cfg_list[$];
      jd_pulse_cfg cfg_of[$];
      int unsigned cfg_from[$];
      int unsigned pulses = 6;
      jd_synth::tone_t tone;
      tone.position = fiber_of_bin(cfg, 500);
      tone.amplitude = 0.5;
      tone.cycles_per_pulse = 0.07;
      tone.phase = 0.3;
      env.synth.tones.push_back(tone);
      cfg.trace_count = cfg.win_length;
      start_chirp_run(cfg, 1.0);
      cfg_from.push_back(0);
      cfg_list.push_back(cfg);
      below = cfg.copy();
      below.comp_shift = jd_apply_rules::MinCompShift - 1;
      lowest = cfg.copy();
      lowest.comp_shift = jd_apply_rules::MinCompShift;
      check(jd_apply_rules::reasons(below) == jd_apply_rules::ReasonRange && jd_apply_rules::reasons(lowest) == 0,
            "the rules do not refuse exactly the lower COMP_SHIFT");

      // Apply both after launch 0, each captured at the next launch
      wait_launch(0);
      apply_case($sformatf("COMP_SHIFT %0d", below.comp_shift), below, 4'(jd_apply_rules::reasons(below)), cfg_from,
                 cfg_list);
      reg_expect(RegCompShift, below.comp_shift);
      apply_case($sformatf("COMP_SHIFT %0d", lowest.comp_shift), lowest, 4'h0, cfg_from, cfg_list);
      check(cfg_from[$] + 2 < pulses, $sformatf("COMP_SHIFT %0d first used by pulse %0d of %0d", lowest.comp_shift,
                                               cfg_from[$], pulses));
      disarm_after(pulses - 1, cfg);
      wait_traces(arm_trace + pulses, 64'(pulses + 3) * 8600);
      drain();

      // Compare every pulse with the set in force
      for (int unsigned k = 0; k < pulses; k++) begin
        cfg_of.push_back(cfg_in_force(k, cfg_from, cfg_list));
        $display("pulse %0d: COMP_SHIFT %0d in force", k, cfg_of[k].comp_shift);
      end
      check_pulses(cfg_of, pulses, 0, 0);
      report_scoreboard("chirp_comp_shift");
    endtask

    task run_chirp_mode_test(string name, output bit found);
      found = 1;
      case (name)
        "chirp_mode_switch": test_chirp_mode_switch();
        "dac_amp_change": test_dac_amp_change();
        "chirp_comp_shift": test_chirp_comp_shift();
        default: found = 0;
      endcase
    endtask
