// Top-level tests

    // Reach the registers straight after reset
    task test_smoke();
      logic [31:0] data;
      reset_block(8);
      reg_expect(RegId, IdValue);
      reg_expect(RegVersion, 32'h0001_0000);
      reg_expect(RegStatus, 32'h1, 32'h1);
      reg_write(RegIrqEnable, 32'h00AA_5501);
      reg_expect(RegIrqEnable, 32'h00AA_5501, 32'h01FF_FFFF);
      reg_write(RegId, 32'h0, 1);
    endtask

    // Fiber position of the scatterer seen by bin b
    function int unsigned fiber_of_bin(jd_pulse_cfg cfg, int unsigned b);
      return 4 * cfg.win_offset + 16 * b - ser_latency - env.synth.delay_bins;
    endfunction

    // Prepare the synthesizer and memory for one configuration
    task setup_scene(jd_pulse_cfg cfg, real noise);
      env.synth.gate_bins = cfg.gate_bins;
      env.synth.fiber_bins = fiber_of_bin(cfg, cfg.win_length) + 1024;
      env.synth.build();
      env.adc.noise_codes = noise;
      env.mem.add_region(40'(cfg.state_base), 16 * longint'(cfg.win_length));
      env.record_adc = 1;
    endtask

    // Disable and wait for the drain to finish
    task drain();
      reg_write(RegCtrl, 32'h0);
      reg_poll(RegStatus, 32'h1, 32'h1, 400_000, "STATUS.IDLE after the drain");
    endtask

    // Trace of grid index k since the last arming, or null when it was skipped
    function jd_trace trace_of(int unsigned k);
      for (int i = int'(arm_trace); i < env.sink.traces.size(); i++)
        if (env.sink.traces[i].pulse_index == 48'(k)) return env.sink.traces[i];
      return null;
    endfunction

    // Check traces, written records and phase steps of the pulses since the last arming
    task check_pulses(jd_pulse_cfg cfg_of[$], int unsigned pulses, bit phase_target, bit timed_status);
      jd_expected exp;
      pulse_records_t recs[];
      real xr[], xi[], yr[], yi[];
      real model_step[][];
      bit model_checked[][];
      bit stream_bad[];
      int unsigned bad;
      real sum_sq = 0.0, peak = 0.0, rms;
      longint unsigned compared = 0;
      jd_pulse_cfg cfg = cfg_of[0];
      collect_records(cfg, pulses, recs);
      model_step = new[pulses];
      model_checked = new[pulses];
      for (int k = 0; k < int'(pulses); k++) begin
        jd_pulse_cfg pcfg = cfg_of[k < cfg_of.size() ? k : cfg_of.size() - 1];
        if (arm_launch + k >= env.launch_pin.rises.size()) begin
          check(0, $sformatf("launch of pulse %0d missing", k));
          return;
        end

        // Take the bins that the streamer could not serve from the written records
        stream_bad = new[0];
        if (timed_status && k > 0) begin
          stream_bad = new[pcfg.win_length];
          foreach (stream_bad[b]) stream_bad[b] = recs[k].seen[b] && recs[k].rec[b].reinit;
        end
        check_pulse(k, trace_of(k), pcfg, stream_bad, exp, xr, xi, yr, yi);
        if (pcfg.win_length != cfg.win_length || pcfg.state_base != cfg.state_base) continue;
        check_records(k, recs, xr, xi, yr, yi, exp, stream_bad, bad);
        model_step[k] = exp.step;
        model_checked[k] = exp.step_checked;
        if (k == 0) continue;
        for (int b = 0; b < int'(cfg.win_length); b++) begin
          real err;
          shortint design_step;
          if (!exp.step_checked[b] || recs[k].rec[b].faded || recs[k].rec[b].reinit) continue;
          design_step = shortint'(recs[k].rec[b].phase - recs[k-1].rec[b].phase);
          err = real'(design_step) - exp.step[b];
          if (err > 32768.0) err -= 65536.0;
          if (err < -32768.0) err += 65536.0;
          err = err * 6.283185307179586 / 65536.0;
          sum_sq += err * err;
          if ((err < 0 ? -err : err) > peak) peak = err < 0 ? -err : err;
          compared++;
        end
      end
      rms = compared == 0 ? 0.0 : $sqrt(sum_sq / real'(compared));
      $display("phase step error over %0d bins above the fading threshold: RMS %0.4f mrad (target 1), peak %0.4f mrad (target 4)",
               compared, rms * 1000.0, peak * 1000.0);
      if (phase_target) begin
        check(compared >= 1000, $sformatf("only %0d steps compared", compared));
        check(rms <= 1.0e-3, "phase step RMS error above 1 mrad");
        check(peak <= 4.0e-3, "phase step peak error above 4 mrad");
        export_phase(cfg, recs, model_step, model_checked);
      end
    endtask

    task check_run(jd_pulse_cfg cfg, int unsigned pulses, bit phase_target);
      jd_pulse_cfg cfg_of[$];
      cfg_of.push_back(cfg);
      check_pulses(cfg_of, pulses, phase_target, 0);
    endtask

    // Few pulses from converter codes to traces, every field checked
    task test_e2e();
      jd_pulse_cfg cfg = new();
      jd_pulse_cfg cfg_of[$];
      jd_synth::tone_t tone;
      longint t0_sec, t0_ns;
      int unsigned pulses = 6;
      cfg.period_ns = 16000;
      cfg.win_offset = 200;
      cfg.win_length = 2048;
      cfg.state_base = 64'h12_3450_0000;
      cfg.gauge = 4;
      cfg.out_mode = 1;
      cfg.out_shift = 8;
      cfg.fade_thresh = 10000;
      cfg.gate_bins = 100;
      tone.position = fiber_of_bin(cfg, 700);
      tone.amplitude = 0.5;
      tone.cycles_per_pulse = 0.07;
      tone.phase = 0.3;
      env.synth.tones.push_back(tone);
      setup_scene(cfg, 1.0);
      reset_block(8);
      $display("[%0d] loading coefficients", env.cycle);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      wait_traces(pulses, 64'(pulses + 3) * 8600);
      drain();
      check_run(cfg, pulses, 0);
      check_pps(ref_interval_ns, 64, cycle_ref);
    endtask

    // Write the converter codes, launches, coefficients and design steps for the NumPy check
    task export_phase(jd_pulse_cfg cfg, ref pulse_records_t recs[], ref real model_step[][],
                                ref bit model_checked[][]);
      int fd;
      if (dump_dir == "") return;
      void'($system({"mkdir -p ", dump_dir}));
      fd = $fopen({dump_dir, "/adc.txt"}, "w");
      check(fd != 0, {"cannot write ", dump_dir, "/adc.txt"});
      if (fd == 0) return;
      $fdisplay(fd, "%0d", env.adc_log_start);
      foreach (env.adc_log_x[i]) $fdisplay(fd, "%0d %0d", env.adc_log_x[i], env.adc_log_y[i]);
      $fclose(fd);
      fd = $fopen({dump_dir, "/pulses.txt"}, "w");
      $fdisplay(fd, "# cycle_r nco_inc win_offset win_length mf_shift fade_thresh");
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d", env.front.cycle_r, cfg.nco_inc, cfg.win_offset, cfg.win_length,
                cfg.mf_shift, cfg.fade_thresh);
      foreach (launch_core[k]) $fdisplay(fd, "%0d", launch_core[k]);
      $fclose(fd);
      fd = $fopen({dump_dir, "/coef.txt"}, "w");
      for (int a = 0; a < 16; a++) begin
        string line = "";
        for (int t = 0; t < 32; t++) line = {line, $sformatf("%0d ", env.front.coef[cfg.mf_set][a][t])};
        $fdisplay(fd, "%s", line);
      end
      $fclose(fd);
      fd = $fopen({dump_dir, "/steps.txt"}, "w");
      $fdisplay(fd, "# pulse bin phase faded reinit xi xq yi yq model_step model_checked");
      foreach (recs[n])
        for (int b = 0; b < int'(cfg.win_length); b++)
          $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0.6f %0d", n, b, recs[n].rec[b].phase,
                    recs[n].rec[b].faded, recs[n].rec[b].reinit, recs[n].rec[b].prev_x.i, recs[n].rec[b].prev_x.q,
                    recs[n].rec[b].prev_y.i, recs[n].rec[b].prev_y.q, model_step[n][b], model_checked[n][b]);
      $fclose(fd);
      $display("[%0d] stimulus and design steps written to %s", env.cycle, dump_dir);
    endtask

    // Phase steps of the design against float64 on the same converter codes
    task test_phase();
      jd_pulse_cfg cfg = new();
      jd_pulse_cfg cfg_of[$];
      jd_synth::tone_t tone;
      longint t0_sec, t0_ns;
      int unsigned pulses = 5;
      cfg.period_ns = 20000;
      cfg.win_offset = 150;
      cfg.win_length = 4096;
      cfg.state_base = 64'h00_8000_0000;
      cfg.gauge = 1;
      cfg.out_mode = 1;
      cfg.out_shift = 8;
      cfg.fade_thresh = 32'h0010_0000;
      cfg.gate_bins = 100;
      tone.position = fiber_of_bin(cfg, 2000);
      tone.amplitude = 1.5;
      tone.cycles_per_pulse = 0.11;
      tone.phase = 0.0;
      env.synth.tones.push_back(tone);
      setup_scene(cfg, 1.0);
      reset_block(8);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      wait_traces(pulses, 64'(pulses + 3) * 10700);
      drain();
      check_run(cfg, pulses, 1);
    endtask

    // Four full pulses after the reinitialized one with the specified memory latency and write stalls
    task test_throughput(bit ideal);
      jd_pulse_cfg cfg = new();
      longint t0_sec, t0_ns;
      int unsigned pulses = 5;
      int unsigned invalid = 0;
      logic [31:0] count;
      cfg.win_offset = 64;
      cfg.win_length = ideal ? 4096 : 131072;
      cfg.period_ns = ideal ? 16000 : 492000;
      cfg.state_base = 64'h40_0000_0000 - 64'h20_0000;
      cfg.gauge = ideal ? 1 : 16;
      cfg.out_mode = 1;
      cfg.out_shift = 8;
      cfg.fade_thresh = 32'h0010_0000;
      cfg.gate_bins = 60;
      if (ideal) begin
        env.mem.rd_lat_min = 1;
        env.mem.rd_lat_max = 1;
        env.mem.b_lat_min = 1;
        env.mem.b_lat_max = 1;
        env.mem.w_stall_frac = 0.0;
      end else begin
        env.mem.rd_lat_min = 107;
        env.mem.rd_lat_max = 800;
        env.mem.w_stall_frac = 0.3;
      end
      $display("read latency %0d to %0d cycles, write channel stalled on %0.0f%% of cycles, %0d bins, L = %0d",
               env.mem.rd_lat_min, env.mem.rd_lat_max, 100.0 * env.mem.w_stall_frac, cfg.win_length, cfg.gauge);
      setup_scene(cfg, 1.0);
      reset_block(8);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      wait_traces(pulses, 64'(pulses + 1) * (64'(cfg.period_ns) * 8 / 15) + 20000);
      drain();
      for (int k = 1; k < int'(pulses) && k < env.sink.traces.size(); k++) invalid += env.sink.traces[k].stream_invalid;
      $display("streamer-invalidated bins over pulses 1 to %0d, from the trailers: %0d (target 0)", pulses - 1,
               invalid);
      check(invalid == 0, "streamer-invalidated bins after the first pulse");
      foreach (CounterRegs[i]) begin
        reg_read(CounterRegs[i], count);
        check(count == 0, $sformatf("counter 0x%03h reads %0d", CounterRegs[i], count));
      end
      $display("write stall cycles %0d of %0d, peak outstanding reads %0d writes %0d", env.mem.w_stall_cycles,
               env.cycle, env.mem.peak_rd_outstanding, env.mem.peak_wr_outstanding);
      check_run(cfg, pulses, 0);
    endtask

    // Common scene of the functional tests
    function jd_pulse_cfg base_cfg();
      jd_pulse_cfg cfg = new();
      cfg.period_ns = 16000;
      cfg.win_offset = 120;
      cfg.win_length = 1024;
      cfg.state_base = 64'h03_1000_0000;
      cfg.gauge = 8;
      cfg.out_mode = 1;
      cfg.out_shift = 8;
      cfg.fade_thresh = 32'h0010_0000;
      cfg.gate_bins = 60;
      return cfg;
    endfunction

    task start_run(jd_pulse_cfg cfg, real noise);
      longint t0_sec, t0_ns;
      setup_scene(cfg, noise);
      reset_block(8);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
    endtask

    // Wait until launch k since the arming has left the pin
    task wait_launch(int unsigned k);
      longint unsigned start = env.cycle;
      while (env.launch_pin.rises.size() <= arm_launch + k && env.cycle - start < 200_000) wait_cycles(16);
      check(env.launch_pin.rises.size() > arm_launch + k, $sformatf("launch %0d never came", k));
    endtask

    // Apply a new set right after launch k, so that pulse k + 2 is the first to use it
    task apply_after(int unsigned k, jd_pulse_cfg cfg);
      logic [31:0] status;
      wait_launch(k);
      write_shadow(cfg);
      reg_write(RegCmd, 32'h1 << CmdApply);
      reg_poll(RegStatus, 32'h1 << StatusApplyPending, 0, 40_000, "APPLY capture");
      reg_read(RegApplyStatus, status);
      check(status[0] && !status[1], $sformatf("APPLY not accepted, APPLY_STATUS 0x%08h", status));
    endtask

    // Synthesizer pulse number of launch k since the arming
    function int unsigned synth_pulse_of(int unsigned k);
      longint rise = env.launch_pin.rises[arm_launch + k];
      foreach (env.synth.launches[n]) if (env.synth.launches[n] == rise) return n;
      check(0, $sformatf("launch %0d since the arming never reached the synthesizer", k));
      return 0;
    endfunction

    static function real tone_phase(jd_synth::tone_t tone, int unsigned n);
      return tone.amplitude * $sin(6.283185307179586 * tone.cycles_per_pulse * real'(n) + tone.phase);
    endfunction

    // Period of 10 us with strain tones, recovered tone against the injected one
    task test_dr1();
      jd_pulse_cfg cfg = base_cfg();
      jd_synth::tone_t tone;
      int unsigned pulses = 12;
      int unsigned aligns = 0;
      bit seen_align[16];
      bit good_bin[1024];
      int unsigned good_bins = 0;
      int unsigned first_bin = 606;
      int unsigned worst_bin = 0, worst_pulse = 0, count = 0;
      real worst_got = 0.0, worst_injected = 0.0, sum_sq = 0.0;
      real worst = 0.0;
      cfg.period_ns = 10000;
      cfg.win_length = 1024;
      cfg.gauge = 128;
      cfg.fade_thresh = 32'h0001_0000;
      cfg.out_mode = 2;
      cfg.out_shift = 0;
      cfg.gate_bins = 43;
      tone.position = fiber_of_bin(cfg, 600);
      tone.amplitude = 1.0;
      tone.cycles_per_pulse = 0.09;
      tone.phase = 0.4;
      env.synth.tones.push_back(tone);
      env.synth.laser_step_rad = 0.3;

      // Keep the echo inside the band of the sample path, which the sub-bin matched-filter phases need
      env.synth.smooth = 1;
      env.front.smooth = 1;
      start_run(cfg, 1.0);
      wait_traces(pulses, 64'(pulses + 3) * 5400);
      drain();
      check_run(cfg, pulses, 0);
      $display("launch 0 since the arming is the synthesizer's pulse %0d", synth_pulse_of(0));

      // Check that bin 0 of every trace is centred 4 * WIN_OFFSET serializer bins after its launch edge
      for (int k = 0; k < int'(pulses) && k < launch_core.size(); k++) begin
        jd_trace tr = trace_of(k);
        longint start = launch_core[k] + 4 * longint'(cfg.win_offset);
        longint slot;
        if (tr == null) continue;
        slot = start - longint'(tr.align);
        check(slot % 8 == 0 && ((slot / 8 - env.cycle_r) % 2) == 0,
              $sformatf("pulse %0d: alignment phase %0d puts bin 0 off the slot grid for window start %0d", k,
                        tr.align, start));
        $display("pulse %0d: launch edge at core position %0d, bin 0 centred at %0d, slot cycle %0d, alignment %0d", k,
                 launch_core[k], start, slot / 8, tr.align);
      end

      // Use only bins whose pair stayed valid in every pulse, since a fade holds a phase and breaks the sum
      // Start 6 bins past the tone, beyond the reach of the Gaussian pulse and the template on unstrained fiber
      for (int b = int'(first_bin); b < 700; b++) begin
        good_bin[b] = 1;
        for (int k = 1; k < int'(pulses); k++) begin
          jd_trace tr = trace_of(k);
          if (tr == null || tr.samples[b] == -32768) good_bin[b] = 0;
        end
        if (good_bin[b]) good_bins++;
      end

      // Compare the raw differential phase across the tone with the strain that the synthesizer injected
      for (int k = 1; k < int'(pulses); k++) begin
        jd_trace tr = trace_of(k);
        real injected = tone_phase(tone, synth_pulse_of(k)) - tone_phase(tone, synth_pulse_of(0));
        if (tr == null) continue;
        $display("pulse %0d: injected %0.4f rad, recovered %0.4f %0.4f %0.4f rad at bins %0d, 650, 699", k, injected,
                 real'(tr.samples[first_bin]) * 6.283185307179586 / 65536.0,
                 real'(tr.samples[650]) * 6.283185307179586 / 65536.0,
                 real'(tr.samples[699]) * 6.283185307179586 / 65536.0, first_bin);
        for (int b = int'(first_bin); b < 700; b++) begin
          real got = real'(tr.samples[b]) * 6.283185307179586 / 65536.0;
          real err = got - injected;
          if (!good_bin[b]) continue;
          sum_sq += err * err;
          count++;
          if (err < 0) err = -err;
          if (err > worst) begin
            worst = err;
            worst_bin = b;
            worst_pulse = k;
            worst_got = got;
            worst_injected = injected;
          end
        end
      end
      for (int k = 0; k < int'(pulses); k++) begin
        jd_trace tr = trace_of(k);
        if (tr != null && !seen_align[tr.align]) begin
          seen_align[tr.align] = 1;
          aligns++;
        end
      end
      $display("recovered tone against the injected one: largest difference %0.3f mrad over %0d bins, %0d alignment phases seen",
               worst * 1000.0, good_bins, aligns);
      $display("RMS difference %0.3f mrad, largest at pulse %0d bin %0d: recovered %0.4f rad, injected %0.4f rad",
               count == 0 ? 0.0 : 1000.0 * $sqrt(sum_sq / real'(count)), worst_pulse, worst_bin, worst_got,
               worst_injected);
      check(good_bins >= 10, $sformatf("only %0d bins across the tone stayed valid", good_bins));
      check(worst <= DifferentialTolerance, $sformatf("recovered tone differs by %0.3f mrad", worst * 1000.0));
      check(aligns >= 3, "the period did not exercise three alignment phases");
    endtask

    // Gauge lengths, output modes and averaging, with faded partners
    task test_gauge();
      jd_pulse_cfg cfg_of[$];
      jd_pulse_cfg cfg = base_cfg();
      jd_synth::tone_t tone;
      jd_synth::span_t span;
      int unsigned plan_gauge[6] = '{1, 2, 255, 256, 7, 256};
      int unsigned plan_mode[6] = '{0, 1, 2, 0, 1, 2};
      int unsigned plan_k[6] = '{10, 0, 0, 16, 4, 0};
      int unsigned plan_avg[6] = '{0, 1, 2, 3, 4, 0};
      int unsigned plan_shift[6] = '{8, 8, 4, 10, 6, 0};
      int unsigned pulses = 2 + 2 * 6;
      tone.position = fiber_of_bin(cfg, 400);
      tone.amplitude = 0.8;
      tone.cycles_per_pulse = 0.13;
      tone.phase = 0.0;
      env.synth.tones.push_back(tone);
      span.lo = fiber_of_bin(cfg, 700);
      span.hi = fiber_of_bin(cfg, 760);
      env.synth.fades.push_back(span);
      cfg.gauge = plan_gauge[0];
      cfg.out_mode = plan_mode[0];
      cfg.hp_k = plan_k[0];
      cfg.avg_log2 = plan_avg[0];
      cfg.out_shift = plan_shift[0];
      start_run(cfg, 1.0);
      cfg_of.push_back(cfg);
      cfg_of.push_back(cfg);
      for (int i = 1; i < 6; i++) begin
        jd_pulse_cfg next = cfg.copy();
        next.gauge = plan_gauge[i];
        next.out_mode = plan_mode[i];
        next.hp_k = plan_k[i];
        next.avg_log2 = plan_avg[i];
        next.out_shift = plan_shift[i];
        apply_after(2 * i - 2, next);
        cfg_of.push_back(next);
        cfg_of.push_back(next);
        cfg = next;
      end
      wait_traces(pulses, 64'(pulses + 3) * 8600);
      drain();
      check_pulses(cfg_of, pulses, 0, 0);
    endtask

    // Host backpressure that overflows the FIFO in a trace and stalls across whole traces
    task test_hostbp();
      jd_pulse_cfg cfg = base_cfg();
      jd_axis_sink::window_t stall;
      int unsigned pulses = 8;
      int unsigned received, launched, lost = 0;
      logic [31:0] count;
      cfg.win_length = 4096;
      cfg.period_ns = 20000;
      env.sink.ready_prob = 0.6;
      start_run(cfg, 1.0);

      // Stall inside pulse 2 and across pulses 4 and 5
      wait_launch(2);
      stall.start = env.cycle + 1500;
      stall.stop = stall.start + 6000;
      env.sink.stall_windows.push_back(stall);
      wait_launch(4);
      stall.start = env.cycle;
      stall.stop = stall.start + 2 * 10667;
      env.sink.stall_windows.push_back(stall);
      wait_traces(pulses - 2, 64'(pulses + 4) * 10700);
      wait_cycles(30000);
      drain();
      received = env.sink.traces.size() - arm_trace;
      launched = env.launch_pin.rises.size() - arm_launch;
      foreach (env.sink.traces[i]) lost += env.sink.traces[i].host_lost;
      $display("traces received %0d of %0d launches, samples lost %0d", received, launched, lost);
      reg_read(RegCntHostLost, count);
      check(count == lost, $sformatf("CNT_HOST_LOST %0d, trailers %0d", count, lost));
      reg_read(RegCntTraceSkipped, count);
      check(count + received == launched, $sformatf("CNT_TRACE_SKIPPED %0d with %0d of %0d traces", count,
                                                    received, launched));
      check(lost > 0, "the stall inside a trace lost no sample");
      check(count > 0, "the stall across traces skipped no trace");
      check_run(cfg, pulses, 0);
    endtask

    // A bin faded to zero in both polarizations and a latency burst longer than the prefetch
    task test_corners();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg cfg_of[$];
      jd_synth::span_t span;
      jd_axi_mem::window_t burst;
      int unsigned pulses = 7;
      int unsigned flagged = 0, faded = 0;
      cfg.win_length = 2048;
      span.lo = fiber_of_bin(cfg, 300);
      span.hi = fiber_of_bin(cfg, 400);
      env.synth.fades.push_back(span);
      start_run(cfg, 0.0);
      wait_launch(3);
      burst.start = env.cycle + 1000;
      burst.stop = burst.start + 300;
      burst.latency = 4000;
      env.mem.lat_windows.push_back(burst);
      wait_traces(pulses, 64'(pulses + 3) * 8600);
      drain();
      cfg_of.push_back(cfg);
      check_pulses(cfg_of, pulses, 0, 1);
      for (int k = 1; k < int'(pulses); k++) begin
        jd_trace tr = trace_of(k);
        if (tr == null) continue;
        flagged += tr.stream_invalid;
        faded += tr.faded;
      end
      $display("latency burst of %0d cycles: %0d streamer-invalidated bins, %0d faded bins", burst.latency, flagged,
               faded);
      check(flagged > 0, "the latency burst invalidated no bin");
      check(faded >= 80 * (pulses - 1), "the zero span did not fade its bins");
    endtask

    // Compare launches and converter codes of this run with those of an earlier run
    function void check_same_stimulus(jd_env first, int unsigned pulses);
      int unsigned launches = first.synth.launches.size();
      int unsigned samples = first.adc_log_x.size();
      int unsigned differ = 0;
      if (env.synth.launches.size() < launches) launches = env.synth.launches.size();
      if (env.adc_log_x.size() < samples) samples = env.adc_log_x.size();
      check(launches >= pulses, $sformatf("only %0d launches in both runs", launches));
      for (int n = 0; n < int'(launches); n++)
        check(env.synth.launches[n] == first.synth.launches[n],
              $sformatf("launch %0d at %0d, at %0d in the first run", n, env.synth.launches[n],
                        first.synth.launches[n]));
      check(env.adc_log_start == first.adc_log_start, "converter logs start at different positions");
      for (int i = 0; i < int'(samples); i++)
        if (env.adc_log_x[i] != first.adc_log_x[i] || env.adc_log_y[i] != first.adc_log_y[i]) differ++;
      check(differ == 0, $sformatf("%0d converter samples differ from the first run", differ));
      $display("[%0d] stimulus against the first run: %0d launches, %0d converter samples compared, %0d differ",
               env.cycle, launches, samples, differ);
    endfunction

    // Outputs with a latency burst against the same run without it
    task test_dr2();
      jd_pulse_cfg cfg = base_cfg();
      jd_synth::tone_t tone;
      jd_synth::span_t span;
      jd_axi_mem::window_t burst;
      int unsigned pulses = 7;
      int unsigned gauge;
      int unsigned flagged = 0, compared = 0, differ = 0;
      shortint reference[][];
      jd_env first;
      if (!$value$plusargs("gauge=%d", gauge)) gauge = 8;
      cfg.win_length = 2048;
      cfg.gauge = gauge;
      cfg.out_mode = 1;
      cfg.hp_k = 0;
      for (int run = 0; run < 2; run++) begin
        if (run == 1) begin

          // Start the second run on the same cycle grid as the first, so every draw repeats
          @(negedge bus.clk);
          first = env;
          env = new(seed, ser_latency, des_latency);
        end
        tone.position = fiber_of_bin(cfg, 1000);
        tone.amplitude = 0.6;
        tone.cycles_per_pulse = 0.1;
        tone.phase = 0.2;
        env.synth.tones.push_back(tone);
        span.lo = fiber_of_bin(cfg, 1500);
        span.hi = fiber_of_bin(cfg, 1530);
        env.synth.fades.push_back(span);
        $display("[%0d] run %0d %s", env.cycle, run, run == 0 ? "without latency burst" : "with latency burst");
        start_run(cfg, 1.0);
        if (run == 1) begin
          wait_launch(3);
          burst.start = env.cycle + 1500;
          burst.stop = burst.start + 200;
          burst.latency = 3000;
          env.mem.lat_windows.push_back(burst);
        end
        wait_traces(pulses, 64'(pulses + 3) * 8600);
        drain();
        if (run == 0) begin
          reference = new[pulses];
          for (int k = 0; k < int'(pulses); k++) begin
            jd_trace tr = trace_of(k);
            reference[k] = new[cfg.win_length];
            if (tr != null) foreach (reference[k][b]) reference[k][b] = tr.samples[b];
          end
        end else begin
          check_same_stimulus(first, pulses);
          for (int k = 0; k < int'(pulses); k++) begin
            jd_trace tr = trace_of(k);
            if (tr == null) continue;
            flagged += tr.stream_invalid;
            for (int b = 0; b < int'(cfg.win_length); b++) begin
              if (tr.samples[b] == -32768) continue;
              compared++;
              if (tr.samples[b] != reference[k][b]) begin
                differ++;
                if (differ <= 5) check(0, $sformatf("pulse %0d bin %0d: %0d with the burst, %0d without", k, b,
                                                   tr.samples[b], reference[k][b]));
              end
            end
          end
        end
      end
      $display("L = %0d: %0d streamer-invalidated bins, %0d unflagged outputs compared, %0d differ", gauge, flagged,
               compared, differ);
      check(flagged > 0, "the latency burst invalidated no bin");
      check(differ == 0, $sformatf("%0d unflagged outputs differ from the run without the burst", differ));
    endtask

    // Reset in mid-traffic, drain then reset, and an access in the first cycle after each reset
    task test_dr6();
      jd_pulse_cfg cfg = base_cfg();
      longint t0_sec, t0_ns;
      start_run(cfg, 1.0);
      wait_traces(2, 40000);
      wait_launch(3);
      wait_cycles(1500);
      $display("[%0d] reset in mid-traffic, partners reset too", env.cycle);
      reset_block(10, 1);
      reg_expect(RegId, IdValue);
      reg_write(RegIrqEnable, 32'h0000_0F0F);
      reg_expect(RegIrqEnable, 32'h0000_0F0F);
      reg_expect(RegStatus, 32'h1, 32'h5);
      write_latencies();
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      wait_traces(arm_trace + 3, 60000);
      wait_launch(3);
      wait_cycles(1500);
      $display("[%0d] drain in mid-window", env.cycle);
      drain();
      check(env.mem.quiet(), "AXI transactions outstanding with IDLE set");
      check(!env.sink.in_frame(), "a trace was left open by the drain");
      check_run(cfg, 3, 0);
      reset_block(10, 0);
      reg_expect(RegId, IdValue);
      write_latencies();
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      wait_traces(arm_trace + 2, 60000);
      drain();
      check(env.sink.truncated == 1, $sformatf("%0d frames cut by resets, expected 1", env.sink.truncated));
      check_run(cfg, 2, 0);
    endtask

    task run_test(string name);
      case (name)
        "smoke": test_smoke();
        "e2e": test_e2e();
        "phase": test_phase();
        "throughput": test_throughput(0);
        "throughput_ideal": test_throughput(1);
        "dr1": test_dr1();
        "gauge": test_gauge();
        "hostbp": test_hostbp();
        "corners": test_corners();
        "dr2": test_dr2();
        "dr6": test_dr6();
        default: check(0, {"unknown test ", name});
      endcase
    endtask
