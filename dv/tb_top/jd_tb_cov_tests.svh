// Top-level tests for the coverage plan

    localparam int unsigned SweepGauges[4] = '{1, 5, 100, 256};
    localparam int unsigned SweepAverages = 5;

    // Selections of a 1,024-bin window: first bin, count and stride
    localparam int unsigned SweepSelections[6][3] = '{
        '{0, 1, 1},
        '{3, 5, 2},
        '{17, 64, 9},
        '{0, 1024, 1},
        '{0, 342, 3},
        '{1023, 1, 1}
    };

    // Configuration number index of the sweep for one output mode
    function jd_pulse_cfg sweep_cfg(jd_pulse_cfg base, int unsigned mode, int unsigned index);
      jd_pulse_cfg cfg = base.copy();
      int unsigned selection = index % 6;
      cfg.out_mode = mode;
      cfg.gauge = SweepGauges[index / SweepAverages];
      cfg.avg_log2 = index % SweepAverages;
      cfg.hp_k = index % 3 == 0 ? 0 : 4 + (index * 5) % 13;
      cfg.out_shift = mode == 2 ? index % 4 : 6 + index % 8;
      cfg.trace_start = SweepSelections[selection][0];
      cfg.trace_count = SweepSelections[selection][1];
      cfg.trace_stride = SweepSelections[selection][2];
      return cfg;
    endfunction

    // Every gauge class and averaging length in one output mode, one set per pulse, against the model
    task test_cov_modes();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg cfg_of[$];
      jd_synth::tone_t tone;
      int unsigned mode;
      int unsigned sets = SweepAverages * 4;
      if (!$value$plusargs("out_mode=%d", mode)) mode = 1;
      $display("[%0d] sweep of output mode %0d over %0d sets", env.cycle, mode, sets);
      tone.position = fiber_of_bin(cfg, 300);
      tone.amplitude = 0.7;
      tone.cycles_per_pulse = 0.09;
      tone.phase = 0.5;
      env.synth.tones.push_back(tone);

      // Run the first set on the reinitialized pulse and the one after it
      cfg = sweep_cfg(cfg, mode, 0);
      start_run(cfg, 1.0);
      cfg_of.push_back(cfg);
      cfg_of.push_back(cfg);

      // Apply the next set after every launch, so that pulse k + 2 is the first to use it
      for (int unsigned index = 1; index < sets; index++) begin
        jd_pulse_cfg next = sweep_cfg(cfg, mode, index);
        apply_after(index - 1, next);
        $display("[%0d] pulse %0d: %s", env.cycle, index + 1, next.describe());
        cfg_of.push_back(next);
        cfg = next;
      end

      // Check every trace, record and counter against the model
      wait_traces(arm_trace + cfg_of.size(), 64'(cfg_of.size() + 3) * 8600);
      wait_window_end(cfg);
      drain();
      check_pulses(cfg_of, cfg_of.size(), 0, 0);
    endtask

    // An NCO increment whose phase steps through every entry of the sine table, against the model
    task test_cov_nco();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg retuned;
      jd_pulse_cfg cfg_of[$];
      int unsigned pulses = 6;
      cfg.win_offset = 0;
      retuned = cfg.copy();

      // Step the table index by 769 entries of 4,096 per sample, which is odd, so every entry is read
      retuned.nco_inc = 32'h3010_0000;
      start_run(cfg, 1.0);
      apply_after(0, retuned);
      $display("[%0d] NCO increment 0x%08h from pulse 2", env.cycle, retuned.nco_inc);
      for (int k = 0; k < int'(pulses); k++) cfg_of.push_back(k < 2 ? cfg : retuned);
      wait_traces(arm_trace + pulses, 64'(pulses + 3) * 8600);
      wait_window_end(retuned);
      drain();
      check_pulses(cfg_of, pulses, 0, 0);
    endtask

    // An ARM refused for a selection past the window, then a good ARM and its pulses against the model
    task test_cov_arm_selection();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg bad = cfg.copy();
      jd_pulse_cfg cfg_of[$];
      logic [31:0] status;
      longint t0_sec, t0_ns;
      int unsigned pulses = 3;
      bad.trace_start = cfg.win_length - 8;
      bad.trace_stride = 3;
      bad.trace_count = 4;
      setup_scene(cfg, 1.0);
      reset_block(8);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();

      // Refuse the ARM with the selection reason only
      write_shadow(bad);
      reg_write(RegCtrl, 32'h1);
      reg_write(RegIrqStatus, 32'hFFFF_FFFF);
      reg_write(RegCmd, 32'h1 << CmdArm);
      reg_poll(RegApplyStatus, 32'h300, 32'h200, 200, "ARM refusal in APPLY_STATUS");
      reg_read(RegApplyStatus, status);
      $display("[%0d] ARM of start %0d count %0d stride %0d: APPLY_STATUS 0x%08h", env.cycle, bad.trace_start,
               bad.trace_count, bad.trace_stride, status);
      check(status[15:12] == 4'b0100, $sformatf("ARM reason 0x%0h, expected the selection bit", status[15:12]));
      reg_expect(RegIrqStatus, 32'h1 << IrqArmRefused, 32'h1 << IrqArmRefused);
      reg_expect(RegStatus, 32'h0, 32'h1 << StatusArmed);

      // Arm the good set and check its pulses
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      for (int k = 0; k < int'(pulses); k++) cfg_of.push_back(cfg);
      wait_traces(arm_trace + pulses, 64'(pulses + 3) * 8600);
      wait_window_end(cfg);
      drain();
      check_pulses(cfg_of, pulses, 0, 0);
    endtask

    task run_cov_test(string name);
      case (name)
        "cov_modes": test_cov_modes();
        "cov_nco": test_cov_nco();
        "cov_arm_selection": test_cov_arm_selection();
        default: check(0, {"unknown test ", name});
      endcase
    endtask
