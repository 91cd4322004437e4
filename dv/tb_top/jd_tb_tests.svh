// Top-level tests

    // Reach the registers straight after reset
    task test_smoke();
      logic [31:0] data;
      reset_block(8);
      reg_expect(RegId, IdValue);
      reg_expect(RegVersion, 32'h0001_0001);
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
      period_of = cfg_of;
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
        check_pulse(k, trace_of(k), pcfg, stream_bad, exp, xr, xi, yr, yi,
                    k + 1 < int'(pulses) ? cfg_of[k + 1 < cfg_of.size() ? k + 1 : cfg_of.size() - 1] : null);
        if (pcfg.win_length != cfg.win_length || pcfg.state_base != cfg.state_base) continue;
        check_records(k, recs, xr, xi, yr, yi, exp, stream_bad, bad);
        model_step[k] = exp.step;
        model_checked[k] = exp.step_checked;
        if (k == 0) continue;
        for (int b = 0; b < int'(cfg.win_length); b++) begin
          real err;
          shortint design_step;
          if (!recs[k].seen[b] || !recs[k-1].seen[b]) continue;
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
    task test_hostbp(bit select);
      jd_pulse_cfg cfg = base_cfg();
      jd_axis_sink::window_t stall;
      int unsigned pulses = 8;
      int unsigned received, launched, lost = 0;
      logic [31:0] count;
      cfg.win_length = 4096;
      cfg.period_ns = 20000;
      if (select) begin
        cfg.trace_start = 50;
        cfg.trace_count = 3990;
        cfg.trace_stride = 1;
      end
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

    // Wait until the window of the last launch has passed, because a trailer can leave before its window ends
    // and a drain discards the write bursts that the window has not yet issued
    task wait_window_end(jd_pulse_cfg cfg);
      int unsigned seen;
      do begin
        longint unsigned last;
        seen = env.launch_pin.rises.size();
        last = longint'(env.launch_pin.rises[seen-1]) / 8;
        while (env.cycle < last + cfg.win_offset / 2 + 2 * cfg.win_length + 800) wait_cycles(16);
      end while (env.launch_pin.rises.size() != seen);
    endtask

    // Apply a set written while trace k is on the stream, so that pulse k + 2 is the first to use it
    task apply_mid_trace(int unsigned k, jd_pulse_cfg cfg, ref jd_pulse_cfg cfg_of[$]);
      logic [31:0] status;
      longint unsigned start;
      wait_launch(k);
      start = env.cycle;
      while (!(env.sink.in_frame() && env.sink.traces.size() == arm_trace + k) && env.cycle - start < 20_000)
        wait_cycles(4);
      wait_cycles(200);
      check(env.sink.in_frame() && env.sink.traces.size() == arm_trace + k,
            $sformatf("trace %0d was not on the stream when the set was written", k));
      $display("[%0d] writing a new set in the middle of trace %0d: %s", env.cycle, k, cfg.describe());
      write_shadow(cfg);
      reg_write(RegCmd, 32'h1 << CmdApply);
      check(env.sink.in_frame(), $sformatf("trace %0d ended before APPLY was written", k));
      reg_poll(RegStatus, 32'h1 << StatusApplyPending, 0, 40_000, "APPLY capture");
      reg_read(RegApplyStatus, status);
      check(status[0] && !status[1], $sformatf("APPLY not accepted, APPLY_STATUS 0x%08h", status));
      check(env.launch_pin.rises.size() <= arm_launch + k + 2,
            $sformatf("APPLY captured with %0d launches since the arming, expected at launch %0d",
                      env.launch_pin.rises.size() - arm_launch, k + 1));
      while (cfg_of.size() < k + 2) cfg_of.push_back(cfg_of[cfg_of.size()-1]);
      cfg_of.push_back(cfg);
    endtask

    // Period, filter, selection and window changed in the middle of a trace
    task test_midtrace();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg cfg_of[$];
      jd_synth::tone_t tone;
      int unsigned pulses = 13;
      cfg.gauge = 8;
      cfg.trace_start = 5;
      cfg.trace_count = 300;
      cfg.trace_stride = 3;
      tone.position = fiber_of_bin(cfg, 500);
      tone.amplitude = 0.6;
      tone.cycles_per_pulse = 0.07;
      tone.phase = 0.1;
      env.synth.tones.push_back(tone);
      start_run(cfg, 1.0);
      cfg_of.push_back(cfg);

      // Shorten the period in the middle of trace 1
      cfg = cfg.copy();
      cfg.period_ns = 11000;
      apply_mid_trace(1, cfg, cfg_of);

      // Change gauge, high-pass, output mode and averaging
      cfg = cfg.copy();
      cfg.gauge = 33;
      cfg.hp_k = 10;
      cfg.out_mode = 0;
      cfg.avg_log2 = 2;
      cfg.out_shift = 10;
      apply_mid_trace(3, cfg, cfg_of);

      // Change the selection
      cfg = cfg.copy();
      cfg.trace_start = 3;
      cfg.trace_count = 200;
      cfg.trace_stride = 4;
      apply_mid_trace(5, cfg, cfg_of);

      // Move and shorten the window, which reinitializes the pulse
      cfg = cfg.copy();
      cfg.win_offset = 300;
      cfg.win_length = 512;
      cfg.trace_count = 100;
      apply_mid_trace(7, cfg, cfg_of);

      // Lengthen the period again
      cfg = cfg.copy();
      cfg.period_ns = 14000;
      cfg.period_frac = 32'h8000_0000;
      apply_mid_trace(9, cfg, cfg_of);
      wait_traces(arm_trace + pulses, 64'(pulses + 3) * 8600);
      wait_window_end(cfg);
      drain();
      check_pulses(cfg_of, pulses, 0, 0);
    endtask

    // Refuse a drawn illegal set at the next launch and check its reason bits against the rules
    task apply_refused(jd_rand_pulse_cfg draw, jd_pulse_cfg base);
      jd_pulse_cfg bad;
      logic [31:0] status;
      int unsigned reasons;
      if (!draw.draw(base, bad)) return;
      reasons = jd_apply_rules::reasons(bad);
      write_shadow_raw(bad);
      reg_write(RegCmd, 32'h1 << CmdApply);
      reg_poll(RegStatus, 32'h1 << StatusApplyPending, 0, 40_000, "APPLY capture");
      reg_read(RegApplyStatus, status);
      $display("[%0d] illegal set breaking %s: APPLY_STATUS 0x%08h, reasons %04b expected: %s", env.cycle,
               draw.broken.name(), status, reasons, draw.describe());
      check(!status[0] && status[1] && status[7:4] == 4'(reasons),
            $sformatf("APPLY of a set breaking %s: APPLY_STATUS 0x%08h, expected reasons %04b", draw.broken.name(),
                      status, reasons));
    endtask

    // New random filter, output and selection at every pulse boundary, and with geometry also period and window,
    // host and memory profiles per pulse, one illegal set refused
    task test_random_cfg(bit geometry);
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg widest;
      longint t0_sec, t0_ns;
      jd_pulse_cfg cfg_of[$];
      jd_rand_pulse_cfg draw = new();
      jd_rand_pulse_cfg illegal = new();
      jd_rand_mem_profile memory = new();
      jd_rand_host_profile host = new();
      jd_rand_scene scene = new();
      int unsigned pulses = 14;
      int unsigned refused_at = 7;
      int unsigned received, launched, lost = 0;
      logic [31:0] count;

      // Seed the process generator from the run's seed as well, because new objects take their seeds from it
      void'($urandom(seed));
      draw.srandom(seed + 17);
      illegal.srandom(seed + 19);
      memory.srandom(seed + 23);
      memory.in_spec_only = 1;
      host.srandom(seed + 29);
      scene.srandom(seed + 31);
      if (geometry) draw.hold_gate(cfg.gate_bins);
      else draw.hold_geometry(cfg);
      illegal.set_illegal(1);
      scene.max_bin = cfg.win_length - 1;
      void'(scene.draw());
      scene.apply(env.synth, int'(fiber_of_bin(cfg, 0)));
      $display("scene: %s", scene.describe());
      if (!draw.draw(cfg, cfg)) return;
      if (!geometry) begin
        start_run(cfg, 1.0);
      end else begin
        // Build the fiber and the state area for the widest window that a draw can give
        widest = cfg.copy();
        widest.win_offset = draw.scene_max_offset;
        widest.win_length = draw.scene_max_length;
        setup_scene(widest, 1.0);
        reset_block(8);
        load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
        write_latencies();
        write_shadow(cfg);
        enable_and_arm(20000, t0_sec, t0_ns);
        $display("[%0d] pulses 0 and 1: %s", env.cycle, cfg.describe());
      end
      cfg_of.push_back(cfg);
      cfg_of.push_back(cfg);
      for (int k = 0; k + 2 < int'(pulses); k++) begin
        jd_pulse_cfg next;
        wait_launch(k);

        // Keep the memory inside the throughput target, because this test expects no streamer-invalidated bin
        if (memory.draw()) memory.apply(env.mem, env.cycle, cfg.state_base);
        if (host.draw()) host.apply(env.sink, env.cycle, 64'(cfg.period_ns) * 8 / 15);
        $display("[%0d] pulse %0d: memory %s, host %s", env.cycle, k, memory.describe(), host.describe());

        // Refuse one illegal set, and keep the one in force
        if (k + 2 == int'(refused_at)) begin
          apply_refused(illegal, cfg);
          cfg_of.push_back(cfg);
          continue;
        end
        if (!draw.draw(cfg, next)) return;
        apply_after(k, next);
        $display("[%0d] pulse %0d: %s", env.cycle, k + 2, next.describe());
        check(env.launch_pin.rises.size() <= arm_launch + k + 2,
              $sformatf("APPLY after launch %0d captured with %0d launches", k,
                        env.launch_pin.rises.size() - arm_launch));
        cfg_of.push_back(next);
        cfg = next;
      end

      // Wait for launches rather than traces, because a host stall can skip a trace
      wait_launch(pulses - 1);
      env.sink.ready_prob = 1.0;
      wait_window_end(cfg);
      drain();
      received = env.sink.traces.size() - arm_trace;
      launched = env.launch_pin.rises.size() - arm_launch;
      for (int i = int'(arm_trace); i < env.sink.traces.size(); i++) lost += env.sink.traces[i].host_lost;
      $display("[%0d] traces received %0d of %0d launches, samples lost to the host %0d", env.cycle, received,
               launched, lost);
      reg_read(RegCntHostLost, count);
      check(count == lost, $sformatf("CNT_HOST_LOST %0d, trailers %0d", count, lost));
      reg_read(RegCntTraceSkipped, count);
      check(count + received == launched, $sformatf("CNT_TRACE_SKIPPED %0d with %0d of %0d traces", count, received,
                                                    launched));
      check(received >= pulses / 2, $sformatf("only %0d traces of %0d pulses to score", received, pulses));
      check_pulses(cfg_of, launched, 0, 0);
    endtask

    // Memory profiles drawn per pulse with latency bursts and error responses, streamer status taken from the records
    task test_random_mem();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg cfg_of[$];
      jd_rand_mem_profile memory = new();
      int unsigned pulses = 16;
      int unsigned launched;
      longint unsigned invalid = 0;

      // Seed the process generator from the run's seed as well, because new objects take their seeds from it
      void'($urandom(seed));
      memory.srandom(seed + 43);
      cfg.win_length = 2048;
      memory.window_bursts = cfg.win_length / 32;
      start_run(cfg, 1.0);
      for (int k = 1; k + 1 < int'(pulses); k++) begin
        wait_launch(k);
        if (memory.draw()) memory.apply(env.mem, env.cycle, cfg.state_base);
        $display("[%0d] pulse %0d: memory %s", env.cycle, k, memory.describe());
      end
      wait_launch(pulses - 1);
      wait_window_end(cfg);
      drain();
      launched = env.launch_pin.rises.size() - arm_launch;
      for (int i = int'(arm_trace); i < env.sink.traces.size(); i++) invalid += env.sink.traces[i].stream_invalid;
      $display("[%0d] %0d launches, %0d streamer-invalidated bins, %0d read and %0d write error responses", env.cycle,
               launched, invalid, env.mem.rerr_bursts, env.mem.berr_bursts);
      cfg_of.push_back(cfg);
      check_pulses(cfg_of, launched, 0, 1);
      expect_counter(RegCntRerr, "CNT_RERR", env.mem.rerr_bursts);
      expect_counter(RegCntBerr, "CNT_BERR", env.mem.berr_bursts);
      check(env.mem.rerr_bursts > 0 && env.mem.berr_bursts > 0, "the drawn profiles injected no read or no write error");
      check(invalid > 0, "the drawn profiles invalidated no bin");
    endtask

    // Arm with a drawn shadow set: a legal set is accepted and disarmed, an illegal one refused with its reasons
    task arm_check(jd_rand_pulse_cfg draw, jd_pulse_cfg cfg);
      longint sec, ns;
      longint unsigned at;
      logic [31:0] status;
      int unsigned reasons = jd_apply_rules::reasons(cfg);
      write_shadow_raw(cfg);
      read_time(sec, ns, at);
      ns += 1_000_000;
      if (ns >= 1_000_000_000) begin
        ns -= 1_000_000_000;
        sec++;
      end
      reg_write(RegT0SecLo, 32'(sec));
      reg_write(RegT0SecHi, 32'(sec >> 32));
      reg_write(RegT0Ns, 32'(ns));
      reg_write(RegCmd, 32'h1 << CmdArm);
      wait_cycles(16);
      reg_read(RegApplyStatus, status);
      if (reasons == 0) begin
        check(status[8] && !status[9], $sformatf("ARM of a legal set refused, APPLY_STATUS 0x%08h: %s", status,
                                                 draw.describe()));
        reg_write(RegCmd, 32'h1 << CmdDisarm);
        reg_poll(RegStatus, 32'h1 << StatusArmed, 0, 200, "STATUS.ARMED clear after DISARM");
      end else begin
        check(!status[8] && status[9] && status[15:12] == 4'(reasons),
              $sformatf("ARM of a set breaking %s: APPLY_STATUS 0x%08h, expected reasons %04b: %s",
                        draw.broken.name(), status, reasons, draw.describe()));
      end
    endtask

    // Draw every random class many times, check each draw against the rules and the corners reached,
    // and arm the block with the pulse sets to compare its checks with the rules
    task test_rand_draws();
      jd_pulse_cfg base = base_cfg();
      jd_pulse_cfg cfg;
      jd_rand_pulse_cfg scene_cfg = new();
      jd_rand_pulse_cfg full = new();
      jd_rand_pulse_cfg illegal = new();
      jd_rand_mem_profile memory = new();
      jd_rand_host_profile host = new();
      jd_rand_pps_scenario pps = new();
      jd_rand_scene scene = new();
      int unsigned draws;
      int unsigned armed = 0;
      string corners[$];
      if (!$value$plusargs("draws=%d", draws)) draws = 100;

      // Seed the process generator from the run's seed as well, because new objects take their seeds from it
      void'($urandom(seed));
      scene_cfg.srandom(seed + 1);
      full.srandom(seed + 2);
      illegal.srandom(seed + 3);
      memory.srandom(seed + 4);
      host.srandom(seed + 5);
      pps.srandom(seed + 6);
      scene.srandom(seed + 7);
      full.name = "pulse_cfg_full";
      full.c_scene.constraint_mode(0);
      illegal.set_illegal(1);
      reset_block(8);
      write_latencies();
      reg_write(RegCtrl, 32'h1);
      $display("[%0d] drawing %0d of each class", env.cycle, draws);
      for (int i = 0; i < int'(draws); i++) begin
        if (scene_cfg.draw(base, cfg)) begin
          arm_check(scene_cfg, cfg);
          armed++;
        end
        if (full.draw(base, cfg)) begin
          arm_check(full, cfg);
          armed++;
        end
        illegal.forced_rule = jd_rand_pulse_cfg::rule_e'(1 + i % int'(jd_rand_pulse_cfg::RuleGate));
        if (illegal.draw(base, cfg)) begin
          arm_check(illegal, cfg);
          armed++;
        end
        void'(memory.draw());
        void'(host.draw());
        if (i % 3 == 0) void'(pps.draw());
        if (i % 2 == 0) void'(scene.draw());
        if (i % 20 == 19) $display("[%0d] %0d draws of each class, %0d sets armed", env.cycle, i + 1, armed);
      end

      // Check that every corner of interest was drawn
      corners = '{"pulse_cfg stride > 1", "pulse_cfg count = 1", "pulse_cfg whole window", "pulse_cfg last bin selected",
                  "pulse_cfg gauge 1", "pulse_cfg gauge 256", "pulse_cfg k bypass", "pulse_cfg k = 4",
                  "pulse_cfg k = 16", "pulse_cfg averaging 16", "pulse_cfg averaging 1", "pulse_cfg mode phase",
                  "pulse_cfg mode strain rate", "pulse_cfg mode differential", "pulse_cfg period 10 us",
                  "pulse_cfg period = round trip", "pulse_cfg window fits exactly", "pulse_cfg_full gauge 256",
                  "pulse_cfg_full k = 16", "pulse_cfg_full window fits exactly"};
      for (int r = int'(jd_rand_pulse_cfg::RulePeriodMin); r <= int'(jd_rand_pulse_cfg::RuleGate); r++) begin
        jd_rand_pulse_cfg::rule_e rule = jd_rand_pulse_cfg::rule_e'(r);
        corners.push_back({"pulse_cfg_illegal ", rule.name()});
      end
      corners = {corners, "mem_profile MemInSpec", "mem_profile MemBursts", "mem_profile MemErrors",
                 "mem_profile latency 1.5 us", "mem_profile stall 30 %", "mem_profile burst beyond prefetch",
                 "host_profile HostFree", "host_profile HostDuty", "host_profile HostStallIn",
                 "host_profile HostStallAcross", "host_profile duty 30 %", "pps_fault PpsMissing",
                 "pps_fault PpsDoubled", "pps_fault PpsGlitch", "pps_fault PpsOutside", "pps_fault PpsLoss",
                 "pps_fault outside early", "pps_fault outside late", "scene fully polarized",
                 "scene sparse scatterers", "scene_tone near Nyquist"};
      foreach (corners[i])
        check(jd_rand_stats::count(corners[i]) > 0, $sformatf("corner never drawn: %s", corners[i]));
      $display("[%0d] %0d corners checked, %0d sets armed", env.cycle, corners.size(), armed);
    endtask

    // Read a counter and compare it with the count expected from the model or the partners
    task expect_counter(logic [11:0] addr, string name, longint unsigned expected, longint unsigned slack = 0);
      logic [31:0] count;
      reg_read(addr, count);
      $display("[%0d] %-18s %0d, expected %0d (slack %0d)", env.cycle, name, count, expected, slack);
      check(longint'(count) >= longint'(expected) - longint'(slack) && longint'(count) <= longint'(expected + slack),
            $sformatf("%s reads %0d, expected %0d within %0d", name, count, expected, slack));
    endtask

    // Counters against the model and the partners' counts, with errors injected in traffic
    task test_counters();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg cfg_of[$];
      jd_synth::span_t span;
      jd_axi_mem::window_t window;
      jd_expected exp;
      longint unsigned base;
      int unsigned launched;
      longint unsigned win_ovr = 0, win_faded = 0, win_faded_slack = 0, win_stream = 0;
      longint unsigned trailer_stream = 0;
      logic [31:0] late, skipped, stale, rerr_bin, dropped, irq_status;
      logic [11:0] all_counters[$];
      int unsigned reads[$];
      int unsigned arm_read, last_burst, skipped_bursts = 0;
      cfg.win_length = 2048;
      cfg.trace_start = 1;
      cfg.trace_count = 600;
      cfg.trace_stride = 3;
      span.lo = fiber_of_bin(cfg, 600);
      span.hi = fiber_of_bin(cfg, 640);
      env.synth.fades.push_back(span);

      // Raise the signal so that some codes reach full scale
      env.synth.rms_codes = 3500.0;
      base = cfg.state_base;
      arm_read = env.mem.ar_log.size();
      start_run(cfg, 1.0);
      records_may_drop = 1;

      // Answer one write with SLVERR and one read with SLVERR
      wait_launch(1);
      env.mem.berr_addr[40'(base + 5 * 512)] = 1;
      wait_launch(2);
      env.mem.rerr_addr[40'(base + 20 * 512)] = 1;

      // Hold AWREADY low across a window so that the write buffer overflows
      wait_launch(4);
      window.start = env.cycle + 200;
      window.stop = window.start + 3000;
      window.latency = 0;
      env.mem.aw_stall_windows.push_back(window);

      // Delay the reads of pulse 7 beyond its window, so its later bursts are skipped and the rest are late
      wait_launch(7);
      window.start = env.cycle + 300;
      window.stop = window.start + 2000;
      window.latency = 9000;
      env.mem.lat_windows.push_back(window);
      wait_traces(arm_trace + 10, 64'(14) * 8600);
      wait_window_end(cfg);
      drain();
      launched = env.launch_pin.rises.size() - arm_launch;
      $display("[%0d] %0d launches, %0d traces", env.cycle, launched, env.sink.traces.size() - arm_trace);
      cfg_of.push_back(cfg);
      missing_records = 0;
      check_pulses(cfg_of, launched, 0, 1);

      // Sum the model's whole-window counts over every launched pulse
      foreach (model_log[i]) begin
        win_ovr += model_log[i].win_ovr;
        win_faded += model_log[i].win_faded;
        win_faded_slack += model_log[i].win_faded_slack;
        win_stream += model_log[i].win_stream_invalid;
      end
      for (int i = int'(arm_trace); i < env.sink.traces.size(); i++)
        trailer_stream += env.sink.traces[i].stream_invalid;
      $display("[%0d] model over the windows: %0d overranged, %0d faded (slack %0d), %0d streamer-invalidated",
               env.cycle, win_ovr, win_faded, win_faded_slack, win_stream);
      $display("[%0d] records never written: %0d", env.cycle, missing_records);
      check(model_log.size() == launched, $sformatf("model ran %0d pulses of %0d", model_log.size(), launched));
      check(win_ovr > 0, "no overranged bin in the scene");
      check(missing_records > 0 && missing_records % 32 == 0,
            $sformatf("%0d records never written, expected whole dropped bursts", missing_records));
      expect_counter(RegCntLaunched, "CNT_LAUNCHED", launched);
      expect_counter(RegCntOverrange, "CNT_OVERRANGE", win_ovr);
      expect_counter(RegCntFade, "CNT_FADE", win_faded, win_faded_slack);
      expect_counter(RegCntBerr, "CNT_BERR", env.mem.berr_bursts);
      expect_counter(RegCntRerr, "CNT_RERR", env.mem.rerr_bursts);
      expect_counter(RegCntRerrBin, "CNT_RERR_BIN", 32 * env.mem.rerr_bursts);
      expect_counter(RegCntDropped, "CNT_DROPPED", missing_records / 32);
      expect_counter(RegCntStale, "CNT_STALE", 32 * (missing_records / 32 + env.mem.berr_bursts));
      expect_counter(RegCntHostLost, "CNT_HOST_LOST", 0);
      expect_counter(RegCntTraceSkipped, "CNT_TRACE_SKIPPED", 0);
      expect_counter(RegCntLaunchSkipped, "CNT_LAUNCH_SKIPPED", 0);
      check(env.mem.berr_bursts == 1 && env.mem.rerr_bursts == 1,
            $sformatf("%0d write and %0d read error responses, one each injected", env.mem.berr_bursts,
                      env.mem.rerr_bursts));

      // Count the bursts that were never read, taking each ascending run of reads as one pulse from pulse 1
      last_burst = 0;
      for (int i = int'(arm_read); i < env.mem.ar_log.size(); i++) begin
        int unsigned burst = int'((longint'(env.mem.ar_log[i]) - longint'(base)) / 512);
        if (reads.size() == 0 || burst <= last_burst) reads.push_back(0);
        reads[reads.size()-1]++;
        last_burst = burst;
      end
      for (int n = 1; n < int'(launched); n++) begin
        int unsigned got = n - 1 < reads.size() ? reads[n-1] : 0;
        $display("[%0d] pulse %0d: %0d of %0d bursts read", env.cycle, n, got, cfg.win_length / 32);
        skipped_bursts += cfg.win_length / 32 - got;
      end
      check(skipped_bursts > 0, "the read stall skipped no burst");
      expect_counter(RegCntSkipped, "CNT_SKIPPED", 32 * skipped_bursts);

      // Late bins are the streamer-invalidated bins of the model that no other counter explains
      reg_read(RegCntLate, late);
      reg_read(RegCntSkipped, skipped);
      reg_read(RegCntStale, stale);
      reg_read(RegCntRerrBin, rerr_bin);
      $display("[%0d] late %0d skipped %0d stale %0d R error bins %0d: sum %0d, model %0d", env.cycle, late, skipped,
               stale, rerr_bin, late + skipped + stale + rerr_bin, win_stream);
      check(late + skipped + stale + rerr_bin == win_stream,
            $sformatf("streamer counters add up to %0d, model %0d", late + skipped + stale + rerr_bin, win_stream));
      check(late > 0, "the read stall made no bin late");

      // Check that every event raised its interrupt
      reg_read(RegIrqStatus, irq_status);
      foreach (CounterIrqs[i])
        check(irq_status[CounterIrqs[i]], $sformatf("IRQ_STATUS 0x%08h lacks bit %0d", irq_status, CounterIrqs[i]));

      // Clear every counter by a write and read it back
      all_counters = '{RegCntLate, RegCntSkipped, RegCntStale, RegCntRerrBin, RegCntRerr, RegCntDropped, RegCntBerr,
                       RegCntFade, RegCntOverrange, RegCntHostLost, RegCntTraceSkipped, RegCntLaunchSkipped,
                       RegCntLaunched};
      foreach (all_counters[i]) begin
        reg_write(all_counters[i], 32'h1234_5678);
        reg_expect(all_counters[i], 32'h0);
      end
      $display("[%0d] %0d counters cleared by a write", env.cycle, all_counters.size());
    endtask

    // Reset in mid-trace with a selection and the partners reset too, an access in the first cycle after reset,
    // then two pulses scored
    task test_reset_select();
      jd_pulse_cfg cfg = base_cfg();
      longint t0_sec, t0_ns;
      int unsigned first;
      cfg.trace_start = 7;
      cfg.trace_count = 150;
      cfg.trace_stride = 5;
      start_run(cfg, 1.0);
      reg_write(RegIrqEnable, 32'h0000_00FF);
      wait_traces(2, 40000);
      wait_launch(3);
      wait_cycles(1500);
      check(env.sink.in_frame(), "no trace on the stream when the reset came");
      $display("[%0d] reset in the middle of trace 3, partners reset too", env.cycle);
      reset_block(10, 1);

      // Start an access in the first cycle after reset
      @(negedge bus.clk);
      first = env.apb.push(0, RegId, 32'h0, 4'h0);
      while (env.apb.completed < first) @(posedge bus.clk);
      $display("[%0d] first access: setup in cycle R + %0d, data 0x%08h", env.cycle,
               longint'(env.apb.done_cycle) - 2 - env.cycle_r, env.apb.last_rdata);
      check(longint'(env.apb.done_cycle) - 2 == env.cycle_r,
            $sformatf("the first access set up in cycle R + %0d, not R",
                      longint'(env.apb.done_cycle) - 2 - env.cycle_r));
      check(env.apb.last_rdata == IdValue && !env.apb.last_err, "ID wrong in the first cycle after reset");
      reg_expect(RegIrqEnable, 32'h0);
      reg_expect(RegStatus, 32'h1, 32'h5);
      reg_expect(RegTraceCount, 32'd131072);
      reg_expect(RegCntLaunched, 32'h0);

      // Run again with the selection and score two pulses
      write_latencies();
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      wait_traces(arm_trace + 2, 40000);
      wait_window_end(cfg);
      drain();
      check(env.sink.truncated == 1, $sformatf("%0d frames cut by resets, expected 1", env.sink.truncated));
      check_run(cfg, env.launch_pin.rises.size() - arm_launch, 0);
      check(model_log.size() >= 2, "fewer than two pulses scored after the reset");
    endtask

    // An APB read queued while rst_ni is low, set up as soon as rst_ni rises, must wait for the end of reset
    task test_reset_early_access();
      jd_pulse_cfg cfg = base_cfg();
      int unsigned early;
      longint unsigned start;
      cfg.trace_start = 7;
      cfg.trace_count = 150;
      cfg.trace_stride = 5;
      start_run(cfg, 1.0);
      reg_write(RegIrqEnable, 32'h0000_00FF);
      wait_launch(2);
      wait_cycles(1500);
      $display("[%0d] reset in mid-traffic with a read queued", env.cycle);
      bus.rst_n <= 1'b0;
      @(posedge bus.clk);
      env.reset(1);
      wait_cycles(6);
      @(negedge bus.clk);
      early = env.apb.push(0, RegIrqEnable, 32'h0, 4'h0);
      wait_cycles(4);
      bus.rst_n <= 1'b1;
      start = env.cycle;
      while (env.apb.completed < early && env.cycle - start < 200) @(posedge bus.clk);
      check(env.apb.completed >= early, "the read queued in reset never completed");
      $display("[%0d] read queued in reset: access ended %0d cycles after cycle R, data 0x%08h", env.cycle,
               longint'(env.apb.done_cycle) - env.cycle_r, env.apb.last_rdata);
      check(longint'(env.apb.done_cycle) >= env.cycle_r + 1, "an access completed before the block left reset");
      check(env.apb.last_rdata == 32'h0 && !env.apb.last_err,
            $sformatf("IRQ_ENABLE reads 0x%08h after reset, expected 0", env.apb.last_rdata));
      reg_expect(RegId, IdValue);
    endtask

    // Wait for the next launch at the pin, whatever its grid index
    task wait_next_launch();
      int unsigned seen = env.launch_pin.rises.size();
      longint unsigned start = env.cycle;
      while (env.launch_pin.rises.size() == seen && env.cycle - start < 100_000) wait_cycles(4);
      check(env.launch_pin.rises.size() > seen, "no launch came");
    endtask

    // Command a time step and wait until the time base has taken it
    task time_step(longint sec, longint ns);
      reg_write(RegStepSecLo, 32'(sec));
      reg_write(RegStepSecHi, 32'(sec >> 32) & 32'hFFFF);
      reg_write(RegStepNs, 32'(ns) & 32'h7FFF_FFFF);
      reg_write(RegStepFrac, 32'h0);
      reg_write(RegCmd, 32'h1 << CmdStep);
      reg_poll(RegStatus, 32'h1 << 10, 0, 2000, "STATUS.STEP_BUSY after a step");
    endtask

    // Cause one event of an interrupt source in running traffic
    task irq_trigger(int unsigned source, jd_pulse_cfg cfg);
      jd_axi_mem::window_t window;
      jd_axis_sink::window_t stall;
      longint t0_sec, t0_ns;
      longint unsigned period_cycles = 64'(cfg.period_ns) * 8 / 15;
      logic [31:0] skips_before, skips_after, status;
      case (source)
        IrqApplied: reg_write(RegCmd, 32'h1 << CmdApply);
        IrqRejected: begin
          // Refuse a zero count the first time and a zero stride the second time
          reg_write(rejected_sets == 0 ? RegTraceCount : RegTraceStride, 0);
          reg_write(RegCmd, 32'h1 << CmdApply);
          reg_poll(RegStatus, 32'h1 << StatusApplyPending, 0, 3 * period_cycles, "APPLY capture");
          reg_read(RegApplyStatus, status);
          check(!status[0] && status[1] && status[7:4] == 4'b0100,
                $sformatf("APPLY with a zero %s: APPLY_STATUS 0x%08h", rejected_sets == 0 ? "count" : "stride",
                          status));
          reg_write(RegTraceCount, cfg.sel_count());
          reg_write(RegTraceStride, cfg.trace_stride);
          rejected_sets++;
        end
        IrqArmRefused: reg_write(RegCmd, 32'h1 << CmdArm, 1);
        IrqStepDisarm: begin
          time_step(2, 0);
          reg_poll(RegStatus, 32'h1 << StatusArmed, 0, 200, "disarm by a step of 2 s");
          enable_and_arm(20000, t0_sec, t0_ns);
        end
        IrqLate, IrqSkipped: begin
          wait_next_launch();
          window.start = env.cycle + 100;
          window.stop = window.start + 1500;
          window.latency = 6000;
          env.mem.lat_windows.push_back(window);
        end
        IrqStale, IrqBerr: env.mem.berr_addr[40'(cfg.state_base + 7 * 512)] = 1;
        IrqDropped: begin
          wait_next_launch();
          window.start = env.cycle + 100;
          window.stop = window.start + 5000;
          env.mem.aw_stall_windows.push_back(window);
        end
        IrqRerr: env.mem.rerr_addr[40'(cfg.state_base + 9 * 512)] = 1;
        IrqHostLost: begin
          wait_next_launch();
          stall.start = env.cycle + 1500;
          stall.stop = stall.start + 6000;
          env.sink.stall_windows.push_back(stall);
        end
        IrqTraceSkipped: begin
          wait_next_launch();
          stall.start = env.cycle;
          stall.stop = stall.start + 2 * period_cycles;
          env.sink.stall_windows.push_back(stall);
        end
        IrqLaunchSkipped: begin
          // A forward step of 0.6 periods brings exactly one grid point too close to the last launch
          reg_read(RegCntLaunchSkipped, skips_before);
          wait_next_launch();
          wait_cycles(period_cycles / 2);
          time_step(0, longint'(cfg.period_ns) * 6 / 10);
          wait_cycles(2 * period_cycles);
          reg_read(RegCntLaunchSkipped, skips_after);
          check(skips_after == skips_before + 1,
                $sformatf("CNT_LAUNCH_SKIPPED rose from %0d to %0d on one step of 0.6 periods", skips_before,
                          skips_after));
        end
        IrqFade: begin
          wait_next_launch();
          env.adc.source = jd_converter::SRC_ZERO;
          wait_cycles(period_cycles);
          env.adc.source = jd_converter::SRC_SYNTH;
        end
        IrqOverrange: begin
          wait_next_launch();
          reg_write(RegTrimXOffset, 32'h7FFF);
          wait_cycles(period_cycles);
          reg_write(RegTrimXOffset, 32'h0);
        end
        IrqTpErr: begin
          // Lock the ramp checker on a ramp, then break the pattern
          reg_write(RegTpCtrl, 32'h1);
          env.adc.source = jd_converter::SRC_RAMP;
          wait_cycles(100);
          reg_expect(RegStatus, 32'h3 << 7, 32'h3 << 7);
          env.adc.source = jd_converter::SRC_SYNTH;
          wait_cycles(100);
          reg_write(RegTpCtrl, 32'h0);
        end
        IrqIdle: begin
          drain();
          enable_and_arm(20000, t0_sec, t0_ns);
        end
        default: check(0, $sformatf("no trigger for IRQ bit %0d", source));
      endcase
    endtask

    // Check irq_o against IRQ_STATUS and IRQ_ENABLE, retrying while an event lands between the reads
    task check_irq_level(logic [31:0] enable, string what);
      logic [31:0] first, second;
      logic level;
      for (int attempt = 0; attempt < 4; attempt++) begin
        reg_read(RegIrqStatus, first);
        wait_cycles(4);
        level = env.irq;
        reg_read(RegIrqStatus, second);
        if (((first & enable) != 0) == ((second & enable) != 0)) begin
          check(level === ((first & enable) != 0), $sformatf("%s: irq_o %b with IRQ_STATUS 0x%08h, IRQ_ENABLE 0x%08h",
                                                             what, level, first, enable));
          return;
        end
      end
      check(0, $sformatf("%s: IRQ_STATUS kept changing", what));
    endtask

    task irq_poll(int unsigned source, longint unsigned budget, string what);
      reg_poll(RegIrqStatus, 32'h1 << source, 32'h1 << source, budget, what);
    endtask

    // Raise one source masked, enable it, clear it and raise it again
    task irq_sequence(int unsigned source, string name, jd_pulse_cfg cfg);
      longint unsigned period_cycles = 64'(cfg.period_ns) * 8 / 15;
      logic [31:0] bit_mask = 32'h1 << source;
      logic [31:0] status;
      $display("[%0d] IRQ %0d %s", env.cycle, source, name);
      reg_write(RegIrqEnable, 32'h0);
      reg_write(RegIrqStatus, bit_mask);
      reg_read(RegIrqStatus, status);
      check(!status[source], $sformatf("%s set again straight after a clear with no event", name));

      // Raise it while masked
      irq_trigger(source, cfg);
      irq_poll(source, 4 * period_cycles, {name, " raised"});
      wait_cycles(2 * period_cycles);
      check_irq_level(32'h0, {name, " masked"});
      check(env.irq === 1'b0, {name, ": irq_o high with IRQ_ENABLE 0"});

      // Enable it
      reg_write(RegIrqEnable, bit_mask);
      check_irq_level(bit_mask, {name, " enabled"});
      check(env.irq === 1'b1, {name, ": irq_o low with the source set and enabled"});

      // Clear it
      reg_write(RegIrqStatus, bit_mask);
      reg_read(RegIrqStatus, status);
      check(!status[source], $sformatf("%s still set after W1C, IRQ_STATUS 0x%08h", name, status));
      check_irq_level(bit_mask, {name, " cleared"});
      check(env.irq === 1'b0, {name, ": irq_o high after the clear"});

      // Raise it again with the enable set
      irq_trigger(source, cfg);
      irq_poll(source, 4 * period_cycles, {name, " raised again"});
      wait_cycles(8);
      check(env.irq === 1'b1, {name, ": irq_o low after the second event"});
      wait_cycles(2 * period_cycles);
      reg_write(RegIrqStatus, bit_mask);
      reg_write(RegIrqEnable, 32'h0);
      wait_cycles(8);
      check(env.irq === 1'b0, {name, ": irq_o high with every source masked"});
    endtask

    // Every interrupt of the sample path, memory, stream, scheduler and control in traffic
    task test_irq();
      jd_pulse_cfg cfg = base_cfg();
      int unsigned sources[$];
      string names[$];
      logic [31:0] count;
      cfg.win_length = 4096;
      cfg.period_ns = 20000;
      cfg.fade_thresh = 0;

      // Select enough of the window for a stall in one trace to overflow the FIFO
      cfg.trace_start = 0;
      cfg.trace_count = 4000;
      cfg.trace_stride = 1;
      start_run(cfg, 1.0);
      reg_write(RegIrqEnable, IrqMask);
      reg_expect(RegIrqEnable, IrqMask);
      sources = '{IrqApplied, IrqRejected, IrqArmRefused, IrqFade, IrqOverrange, IrqTpErr, IrqLate, IrqSkipped,
                  IrqStale, IrqBerr, IrqDropped, IrqRerr, IrqHostLost, IrqTraceSkipped, IrqLaunchSkipped,
                  IrqStepDisarm, IrqIdle};
      names = '{"APPLIED", "REJECTED", "ARM_REFUSED", "FADE", "OVERRANGE", "TP_ERR", "LATE", "SKIPPED", "STALE",
                "BERR", "DROPPED", "RERR", "HOST_LOST", "TRACE_SKIPPED", "LAUNCH_SKIPPED", "STEP_DISARM", "IDLE"};
      wait_launch(1);
      foreach (sources[i]) irq_sequence(sources[i], names[i], cfg);
      drain();

      // Check the counters behind the stream and memory sources for the granularity the specification gives
      reg_read(RegCntSkipped, count);
      check(count > 0 && count % 32 == 0,
            $sformatf("CNT_SKIPPED %0d after two read stalls, expected whole bursts", count));
      reg_read(RegCntLate, count);
      check(count > 0, "CNT_LATE 0 after two read stalls");
      reg_read(RegCntHostLost, count);
      check(count > 0 && count % 8 == 0, $sformatf("CNT_HOST_LOST %0d, expected whole beats", count));
      reg_read(RegCntTraceSkipped, count);
      check(count > 0, "CNT_TRACE_SKIPPED 0 after two stalls across traces");
    endtask

`include "jd_tb_servo_tests.svh"

    // Wait until nominal edge k of the plant has passed the pin and the interval after it has ended
    task plant_wait_edge(int k);
      longint unsigned interval_cycles = longint'(real'(ref_interval_ns) / 1.875);
      while (plant.vcxo.true_at(real'(8 * longint'(env.cycle))) < plant.ref_pps.nominal(k) + real'(ref_interval_ns) / 4.0)
        servo_wait(2048);
      servo_wait(interval_cycles);
    endtask

    // Reference PPS faults drawn at random while the servo is locked, on the closed-loop plant. Every counter is
    // compared with the fault list and with the servo model, and every DAC frame with the model.
    task test_random_pps();
      jd_pulse_cfg cfg = base_cfg();
      jd_rand_pps_scenario scenario = new();
      servo_regs_t regs;
      longint t0_sec, t0_ns;
      longint unsigned interval_cycles = longint'(real'(ref_interval_ns) / 1.875);
      logic [31:0] start_count[8];
      int unsigned expected[8];
      logic [31:0] value, status;
      cfg.period_ns = 16000;

      // Seed the process generator from the run's seed as well, because new objects take their seeds from it
      void'($urandom(seed));
      scenario.srandom(seed + 37);
      env.adc.source = jd_converter::SRC_ZERO;
      env.mem.add_region(40'(cfg.state_base), 16 * longint'(cfg.win_length));
      reset_block(8);
      write_latencies();
      servo_setup(regs);
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);

      // Start the model and the loop with the plant's first reference edge a little later
      servo = new();
      servo.configure(regs, ref_interval_ns, jd_servo_model::tu_t'(64'h1_E000_0000));
      servo.calibrate(longint'(cycle_ref), jd_servo_model::tu_t'(time_ref));
      reg_write(RegServoCtrl, 32'h1);
      servo_predict(longint'(env.apb.done_cycle) - 1);
      servo.activate(longint'(env.apb.done_cycle));
      plant_start(real'(8 * (env.cycle + 2000)) + 0.37);
      wait_locked("first lock");
      servo_predict(longint'(env.cycle));
      servo_check_counters();
      if (!scenario.draw()) return;
      foreach (scenario.faults[f]) $display("[%0d] servo: fault %0d drawn, %s", env.cycle, f, scenario.faults[f].describe());
      foreach (start_count[i]) reg_read(ServoCounterRegs[i], start_count[i]);
      foreach (expected[i]) expected[i] = 0;

      // Count in the order of ServoCounterRegs: ref_loss, glitch, doubled, missing, outside, gained, lost, return
      foreach (scenario.faults[f]) begin
        jd_rand_pps_fault fault = scenario.faults[f];
        int k;
        int last;
        servo_wait(longint'(fault.gap) * interval_cycles);

        // Change the first nominal edge that the plant has not drawn yet
        k = plant.ref_pps.next_index + 1;
        last = k;
        $display("[%0d] servo: fault %0d at edge %0d, %s", env.cycle, f, k, fault.describe());
        case (fault.kind)
          jd_rand_pps_fault::PpsMissing, jd_rand_pps_fault::PpsLoss: begin
            last = k + int'(fault.lost) - 1;
            plant.ref_pps.lost_from = k;
            plant.ref_pps.lost_to = last;
            if (fault.lost < regs.loss_count) begin
              expected[3] += fault.lost;
            end else begin
              expected[0]++;
              expected[3] += regs.loss_count;
              expected[5]++;
              expected[6]++;
              expected[7]++;
            end
          end
          jd_rand_pps_fault::PpsDoubled: begin
            plant.ref_pps.extra_after_ns[k] = real'(fault.doubled_offset) * jd_vcxo::BinNs;
            plant.ref_pps.extra_width_ns[k] = PlantWidthNs;
            expected[2]++;
          end

          // Half a bin short of the drawn width, so that the VCXO's offset cannot stretch it to GLITCH_MIN
          jd_rand_pps_fault::PpsGlitch: begin
            plant.ref_pps.width_at[k] = (real'(fault.glitch_width) - 0.5) * jd_vcxo::BinNs;
            expected[1]++;
            expected[3]++;
          end
          default: begin
            real shift = real'(fault.outside_shift) * jd_vcxo::BinNs;
            plant.ref_pps.move_ns[k] = fault.outside_early ? -shift : shift;
            expected[4]++;
            expected[3]++;
          end
        endcase
        plant_wait_edge(last);
        if (fault.kind == jd_rand_pps_fault::PpsLoss) wait_locked("relock after a reference loss");
        servo_predict(longint'(env.cycle));
        servo_check_counters();
      end

      // Let the last interval end, then compare every counter with the fault list
      servo_wait(2 * interval_cycles);
      for (int i = 0; i < 8; i++) begin
        reg_read(ServoCounterRegs[i], value);
        $display("[%0d] servo counter %-11s rose by %0d, expected %0d", env.cycle, ServoCounterEvents[i],
                 value - start_count[i], expected[i]);
        check(value - start_count[i] == expected[i], $sformatf("counter %s rose by %0d over the scenario, expected %0d",
                                                          ServoCounterEvents[i], value - start_count[i], expected[i]));
      end
      reg_read(RegStatus, status);
      check(status[StatusLocked], "STATUS.LOCKED clear after the scenario");
      servo_check_counters();

      // Switch the loop off, which settles the model's DAC queue, and compare every DAC frame
      reg_write(RegServoCtrl, 32'h0);
      servo_predict(longint'(env.apb.done_cycle) - 1);
      servo.deactivate(longint'(env.apb.done_cycle));
      servo_wait(DacFrameWait);
      servo_check_counters();
      plant_check_dac();
      $display("[%0d] servo: counters compared with the model %0d times, %0d reads skipped next to an event",
               env.cycle, counter_checks, counter_races);
      drain();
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
        "hostbp": test_hostbp(0);
        "hostbp_select": test_hostbp(1);
        "corners": test_corners();
        "dr2": test_dr2();
        "dr6": test_dr6();
        "servo_lock": test_servo_lock();
        "servo_irq": test_servo_irq();
        "servo_flag_edges": test_servo_flag_edges();
        "midtrace": test_midtrace();
        "random_cfg": test_random_cfg(0);
        "random_geom": test_random_cfg(1);
        "random_mem": test_random_mem();
        "rand_draws": test_rand_draws();
        "random_pps": test_random_pps();
        "counters": test_counters();
        "reset_select": test_reset_select();
        "reset_early_access": test_reset_early_access();
        "irq": test_irq();
        "win_overlap", "nco_retune", "carrier_shift", "full_scale", "win_pending_nco": run_sample_test(name);
        "cov_modes", "cov_nco", "cov_arm_selection": run_cov_test(name);
        "step_after_reset", "step_rollover", "step_open_window": run_step_test(name);
        "reenable", "reenable_chirp", "reenable_refused", "reenable_refused_chirp", "refused_unwritten",
            "refused_unwritten_chirp": run_reenable_test(name);
        default: begin
          bit found;
          run_chirp_test(name, found);
          if (!found) run_chirp_ctrl_test(name, found);
          if (!found) run_chirp_mode_test(name, found);
          check(found, {"unknown test ", name});
        end
      endcase
    endtask

`include "jd_tb_sample_tests.svh"
`include "jd_tb_cov_tests.svh"
`include "jd_tb_step_tests.svh"
`include "jd_tb_header_tests.svh"
`include "jd_tb_chirp_tests.svh"
`include "jd_tb_chirp_ctrl_tests.svh"
`include "jd_tb_chirp_mode_tests.svh"
`include "jd_tb_reenable_tests.svh"
