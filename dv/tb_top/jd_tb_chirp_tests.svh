    // Chirp-mode sample path tests

    // DC gain of the interpolating low-pass in the matched filter, which keeps a bin near the echo's level in codes
    localparam real InterpolatorGain = 0.25;

    // Largest part of H as loaded, under the specification's limit of 131,071
    localparam real HPeak = 120000.0;

    // Sweep of the test chirps, 150 MHz centred on the carrier, in 2^-32 cycles per DAC sample
    localparam int ChirpSpan = 32'h2400_0000;

    // Chirp of the given length sweeping ChirpSpan across it, compressed over the same length
    function jd_pulse_cfg chirp_cfg(int unsigned length = 64);
      jd_pulse_cfg cfg = base_cfg();
      cfg.chirp = 1;
      cfg.chirp_bins = length;
      cfg.comp_bins = length;
      cfg.chirp_f0 = -(ChirpSpan / 2);
      cfg.chirp_rate = int'(longint'(ChirpSpan) * 64 / longint'(length));
      return cfg;
    endfunction

    // Prepare the synthesizer and the memory for a chirp-mode configuration, with the fiber reaching past the
    // look-ahead bins
    task setup_chirp_scene(jd_pulse_cfg cfg, real noise);
      env.synth.chirp_bins = cfg.chirp_bins;
      env.synth.chirp_f0 = cfg.chirp_f0;
      env.synth.chirp_rate = cfg.chirp_rate;
      env.synth.gate_bins = cfg.gate_bins;
      env.synth.fiber_bins = fiber_of_bin(cfg, cfg.capture_length()) + 1024;
      env.synth.build();
      env.adc.noise_codes = noise;
      env.mem.add_region(40'(cfg.state_base), 16 * longint'(cfg.win_length));
      env.record_adc = 1;
    endtask

    // Write the interpolating low-pass into every phase of a matched-filter set
    task load_interpolator(int unsigned set);
      env.front.make_interpolator(set, InterpolatorGain);
      reg_write(RegCoefAddr, set << 9);
      for (int a = 0; a < 16; a++)
        for (int t = 0; t < 32; t++) reg_write(RegCoefData, 32'(env.front.coef[set][a][t] & 16'hFFFF));
    endtask

    // Build H from the chirp's reference at the bin rate, scale it to HPeak, load it through H_ADDR, H_DATA_I
    // and H_DATA_Q, and choose COMP_SHIFT so that compressed backscatter keeps the level of its input
    task load_chirp_reference(jd_pulse_cfg cfg, bit choose_shift = 1);
      real h_re[$], h_im[$];
      real pad_re[1024], pad_im[1024];
      int h_i[1024], h_q[1024];
      real peak = 0.0, scale, sum2 = 0.0, sum4 = 0.0, gain;
      int errors_before = env.comp.range_errors;
      env.front.chirp_reference(cfg, h_re, h_im);

      // Scale h so that the largest part of its spectrum is HPeak
      foreach (pad_re[j]) begin
        pad_re[j] = j < h_re.size() ? h_re[j] : 0.0;
        pad_im[j] = j < h_im.size() ? h_im[j] : 0.0;
      end
      env.comp.fft(pad_re, pad_im, 1'b0);
      foreach (pad_re[f]) begin
        if (pad_re[f] > peak) peak = pad_re[f];
        if (-pad_re[f] > peak) peak = -pad_re[f];
        if (pad_im[f] > peak) peak = pad_im[f];
        if (-pad_im[f] > peak) peak = -pad_im[f];
      end
      scale = HPeak / peak;
      foreach (h_re[j]) begin
        h_re[j] *= scale;
        h_im[j] *= scale;
      end
      env.comp.load_reference(int'(cfg.comp_set), int'(cfg.comp_bins), h_re, h_im, h_i, h_q);
      check(env.comp.range_errors == errors_before, "H of the chirp reference outside 18 bits");

      // Write the set in memory order, address a holding H(rev(a))
      reg_write(RegHAddr, 32'(cfg.comp_set) << 10);
      for (int a = 0; a < 1024; a++) begin
        reg_write(RegHDataI, 32'(h_i[a]) & 32'h3_FFFF);
        reg_write(RegHDataQ, 32'(h_q[a]) & 32'h3_FFFF);
      end

      // Compressed white input grows by sqrt(sum |H|^4 / sum |H|^2), which the shift takes back
      foreach (h_i[a]) begin
        real power = real'(h_i[a]) * real'(h_i[a]) + real'(h_q[a]) * real'(h_q[a]);
        sum2 += power;
        sum4 += power * power;
      end
      gain = $sqrt(sum4 / sum2);
      if (choose_shift) begin
        int shift = int'($floor($ln(gain) / $ln(2.0) + 0.5));
        if (shift < int'(jd_apply_rules::MinCompShift)) shift = jd_apply_rules::MinCompShift;
        if (shift > 31) shift = 31;
        cfg.comp_shift = shift;
      end
      $display("[%0d] H set %0d loaded: %0d taps, chirp %0d bins, f0 %0d, rate %0d, gain %0.0f, COMP_SHIFT %0d",
               env.cycle, cfg.comp_set, cfg.comp_bins, cfg.chirp_bins, cfg.chirp_f0, cfg.chirp_rate, gain,
               cfg.comp_shift);
    endtask

    // Reset, switch to chirp mode, load the matched filter and H, and arm
    task start_chirp_run(jd_pulse_cfg cfg, real noise);
      longint t0_sec, t0_ns;
      setup_chirp_scene(cfg, noise);
      reset_block(8);
      reg_write(RegLaunchMode, 32'h1);
      reg_expect(RegStatus, 32'h1 << StatusLaunchMode, 32'h1 << StatusLaunchMode);
      load_interpolator(cfg.mf_set);
      load_chirp_reference(cfg);
      write_latencies();
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
    endtask

    // Disarm right after launch k, so that the drain cuts no later pulse and the counters hold only the pulses
    // that the model runs
    task disarm_after(int unsigned k, jd_pulse_cfg cfg);
      longint unsigned start = env.cycle;
      longint unsigned budget = 64'(k + 3) * (64'(cfg.period_ns) * 8 / 15) + 30000;
      while (env.launch_pin.rises.size() <= arm_launch + k && env.cycle - start < budget) wait_cycles(16);
      check(env.launch_pin.rises.size() > arm_launch + k, $sformatf("launch %0d never came", k));
      reg_write(RegCmd, 32'h1 << CmdDisarm);
    endtask

    // Print the scoreboard's figures
    function void report_scoreboard(string what);
      real rms = env.sb.valid_compared == 0 ? 0.0 : $sqrt(env.sb.sum_sq_err / real'(env.sb.valid_compared));
      $display("[%0d] %s: %0d traces, %0d samples checked (%0d without a decided value), %0d valid samples compared, RMS difference %0.3f LSB, largest %0d LSB, %0d scoreboard errors",
               env.cycle, what, env.sb.traces_checked, env.sb.samples_checked, env.sb.samples_dont_care,
               env.sb.valid_compared, rms, env.sb.max_abs_err, env.sb.errors);
    endfunction

    // A few short pulses from converter codes to traces, every field checked
    task test_chirp_smoke();
      jd_pulse_cfg cfg = chirp_cfg();
      jd_synth::tone_t tone;
      int unsigned pulses = 4;
      tone.position = fiber_of_bin(cfg, 500);
      tone.amplitude = 0.5;
      tone.cycles_per_pulse = 0.07;
      tone.phase = 0.3;
      env.synth.tones.push_back(tone);
      start_chirp_run(cfg, 1.0);
      wait_traces(pulses, 64'(pulses + 3) * 8600);
      drain();
      check_run(cfg, pulses, 0);
      report_scoreboard("chirp_smoke");
    endtask

    // Write what the NumPy check needs beyond the gate-mode export: the compressor settings and H in memory order
    task export_chirp(jd_pulse_cfg cfg);
      int fd;
      if (dump_dir == "") return;
      fd = $fopen({dump_dir, "/chirp.txt"}, "w");
      check(fd != 0, {"cannot write ", dump_dir, "/chirp.txt"});
      if (fd == 0) return;
      $fdisplay(fd, "# comp_bins comp_shift comp_set front_rms comp_sigmas");
      $fdisplay(fd, "%0d %0d %0d %0.4f %0.2f", cfg.comp_bins, cfg.comp_shift, cfg.comp_set, env.model.front_rms,
                env.model.comp_sigmas);
      for (int a = 0; a < 1024; a++)
        $fdisplay(fd, "%0d %0d", env.comp.h_mem_i[cfg.comp_set][a], env.comp.h_mem_q[cfg.comp_set][a]);
      $fclose(fd);
    endtask

    // Phase steps of the design against float64 on the same converter codes, in chirp mode
    task test_chirp_phase();
      jd_pulse_cfg cfg = chirp_cfg();
      jd_synth::tone_t tone;
      int unsigned pulses = 5;
      cfg.period_ns = 20000;
      cfg.win_offset = 150;
      cfg.win_length = 4096;
      cfg.state_base = 64'h00_8000_0000;
      cfg.gauge = 1;
      cfg.fade_thresh = 32'h0010_0000;
      tone.position = fiber_of_bin(cfg, 2000);
      tone.amplitude = 1.5;
      tone.cycles_per_pulse = 0.11;
      tone.phase = 0.0;
      env.synth.tones.push_back(tone);
      start_chirp_run(cfg, 1.0);
      wait_traces(pulses, 64'(pulses + 3) * 10700);
      drain();
      check_run(cfg, pulses, 1);
      export_chirp(cfg);
      report_scoreboard("chirp_phase");
    endtask

    // Four full pulses after the reinitialized one with the specified memory latency and write stalls
    task test_chirp_throughput();
      jd_pulse_cfg cfg = chirp_cfg();
      int unsigned pulses = 5;
      int unsigned invalid = 0;
      logic [31:0] count;
      longint c0;
      cfg.win_offset = 64;
      cfg.win_length = 131072;
      cfg.state_base = 64'h40_0000_0000 - 64'h20_0000;
      cfg.gauge = 16;
      cfg.trace_count = 0;

      // Take a shorter window or compression length from the command line, to narrow down a failure
      void'($value$plusargs("win_length=%d", cfg.win_length));
      void'($value$plusargs("comp_bins=%d", cfg.comp_bins));

      // Take the shortest period that APPLY allows at this window, look-ahead and hop margin
      cfg.period_ns = shortest_period(cfg);
      env.mem.rd_lat_min = 107;
      env.mem.rd_lat_max = 800;
      env.mem.w_stall_frac = 0.3;
      $display("read latency %0d to %0d cycles, write channel stalled on %0.0f%% of cycles, %0d bins, L = %0d, period %0d ns",
               env.mem.rd_lat_min, env.mem.rd_lat_max, 100.0 * env.mem.w_stall_frac, cfg.win_length, cfg.gauge,
               cfg.period_ns);
      start_chirp_run(cfg, 1.0);
      wait_launch(0);
      c0 = window_slot(0, cfg);
      $display("[%0d] pulse 0: window opens in cycle %0d, last look-ahead bin at the compressor in cycle %0d",
               env.cycle, c0, c0 + 91 + 2 * longint'(cfg.capture_length() - 1));
      disarm_after(pulses - 1, cfg);
      wait_traces(pulses, 64'(pulses + 1) * (64'(cfg.period_ns) * 8 / 15) + 20000);
      drain();
      for (int k = 1; k < int'(pulses) && arm_trace + k < env.sink.traces.size(); k++)
        invalid += env.sink.traces[arm_trace + k].stream_invalid;
      $display("streamer-invalidated bins over pulses 1 to %0d, from the trailers: %0d (target 0)", pulses - 1,
               invalid);
      check(env.sink.traces.size() >= arm_trace + pulses, "fewer traces than pulses");
      check(invalid == 0, "streamer-invalidated bins after the first pulse");
      foreach (CounterRegs[i]) begin
        reg_read(CounterRegs[i], count);
        check(count == 0, $sformatf("counter 0x%03h reads %0d", CounterRegs[i], count));
      end
      $display("write stall cycles %0d of %0d, peak outstanding reads %0d writes %0d", env.mem.w_stall_cycles,
               env.cycle, env.mem.peak_rd_outstanding, env.mem.peak_wr_outstanding);
      check_run(cfg, pulses, 0);
      report_scoreboard("chirp_throughput");
    endtask

    // Squared magnitude of the stored samples of bin b in pulse n
    static function real record_power(ref pulse_records_t recs[], input int unsigned n, input int unsigned b);
      record_t r = recs[n].rec[b];
      return real'(r.prev_x.i) ** 2 + real'(r.prev_x.q) ** 2 + real'(r.prev_y.i) ** 2 + real'(r.prev_y.q) ** 2;
    endfunction

    // Point scatterers at chosen bins: each compressed peak, in the records and in the model, on its own bin
    task test_chirp_points();
      jd_pulse_cfg cfg = chirp_cfg();
      jd_synth::point_t point;
      pulse_records_t recs[];
      int unsigned point_bins[6] = '{20, 140, 460, 511, 600, 1000};
      int unsigned pulses = 4;
      int unsigned peaks = 0, model_peaks = 0;
      foreach (point_bins[i]) begin
        point.position = fiber_of_bin(cfg, point_bins[i]);
        point.amplitude = 1000.0;
        env.synth.points.push_back(point);
      end
      env.synth.points_only = 1;
      start_chirp_run(cfg, 1.0);
      wait_traces(pulses, 64'(pulses + 3) * 8600);
      drain();
      check_run(cfg, pulses, 0);
      collect_records(cfg, pulses, recs);
      for (int n = 0; n < int'(pulses); n++)
        foreach (point_bins[i]) begin
          int unsigned best = point_bins[i];
          real side = 0.0;
          real peak = record_power(recs, n, point_bins[i]);
          if (!recs[n].seen[point_bins[i]]) begin
            check(0, $sformatf("pulse %0d: record of bin %0d never written", n, point_bins[i]));
            continue;
          end

          // Find the strongest bin within 32 of the point, and the strongest beyond the main lobe
          for (int b = int'(point_bins[i]) - 32; b <= int'(point_bins[i]) + 32; b++) begin
            real power;
            if (b < 0 || b >= int'(cfg.win_length) || !recs[n].seen[b]) continue;
            power = record_power(recs, n, b);
            if (power > record_power(recs, n, best)) best = b;
            if ((b < int'(point_bins[i]) - 2 || b > int'(point_bins[i]) + 2) && power > side) side = power;
          end
          $display("pulse %0d point at bin %0d: peak on bin %0d, %0.1f dB above the strongest bin beyond 2 bins", n,
                   point_bins[i], best, 10.0 * $log10(peak / (side + 1.0)));
          check(best == point_bins[i], $sformatf("pulse %0d: point at bin %0d peaks on bin %0d", n, point_bins[i], best));
          check(peak > 4.0 * side, $sformatf("pulse %0d: point at bin %0d only %0.1f dB above its surroundings", n,
                                             point_bins[i], 10.0 * $log10(peak / (side + 1.0))));
          if (best == point_bins[i]) peaks++;
        end

      // The model's compressed samples of the last pulse must peak on the same bins
      foreach (point_bins[i]) begin
        int unsigned best = point_bins[i];
        for (int b = int'(point_bins[i]) - 32; b <= int'(point_bins[i]) + 32; b++) begin
          if (b < 0 || b >= int'(cfg.win_length)) continue;
          if (model_power(b) > model_power(best)) best = b;
        end
        check(best == point_bins[i], $sformatf("model: point at bin %0d peaks on bin %0d", point_bins[i], best));
        if (best == point_bins[i]) model_peaks++;
      end
      $display("[%0d] chirp_points: %0d of %0d peaks on their own bin in the records, %0d of %0d in the model",
               env.cycle, peaks, pulses * $size(point_bins), model_peaks, $size(point_bins));
      report_scoreboard("chirp_points");
    endtask

    function real model_power(int b);
      return env.bin_xr[b] ** 2 + env.bin_xi[b] ** 2 + env.bin_yr[b] ** 2 + env.bin_yi[b] ** 2;
    endfunction

    // Period and compressor shift changed in the middle of a trace
    task test_chirp_midtrace();
      jd_pulse_cfg cfg = chirp_cfg();
      jd_pulse_cfg cfg_of[$];
      jd_synth::tone_t tone;
      int unsigned pulses = 11;
      cfg.gauge = 8;
      cfg.trace_start = 5;
      cfg.trace_count = 300;
      cfg.trace_stride = 3;
      tone.position = fiber_of_bin(cfg, 500);
      tone.amplitude = 0.6;
      tone.cycles_per_pulse = 0.07;
      tone.phase = 0.1;
      env.synth.tones.push_back(tone);
      start_chirp_run(cfg, 1.0);
      cfg_of.push_back(cfg);

      // Shorten the period in the middle of trace 1
      cfg = cfg.copy();
      cfg.period_ns = 11000;
      apply_mid_trace(1, cfg, cfg_of);

      // Halve the compressed samples, which keeps the phase and does not reinitialize the pulse
      cfg = cfg.copy();
      cfg.comp_shift = cfg.comp_shift + 1;
      apply_mid_trace(3, cfg, cfg_of);

      // Change gauge and selection
      cfg = cfg.copy();
      cfg.gauge = 33;
      cfg.trace_start = 3;
      cfg.trace_count = 200;
      cfg.trace_stride = 4;
      apply_mid_trace(5, cfg, cfg_of);

      // Lengthen the period to a fraction of a nanosecond
      cfg = cfg.copy();
      cfg.period_ns = 14000;
      cfg.period_frac = 32'h8000_0000;
      apply_mid_trace(7, cfg, cfg_of);
      wait_traces(arm_trace + pulses, 64'(pulses + 3) * 8600);
      wait_window_end(cfg);
      wait_cycles(CompLatency);
      drain();
      check_pulses(cfg_of, pulses, 0, 0);
      report_scoreboard("chirp_midtrace");
    endtask

    // A time base 1.6 % fast brings launches 5,247.5 cycles apart, against a window that counts as open for
    // 2 (W + C - 1 + 512) = 5,248 cycles, so some launches find the last window open and are refused
    task test_chirp_refused();
      jd_pulse_cfg cfg = chirp_cfg();
      int unsigned launches = 12;
      int unsigned refused = 0, traces = 0, stale_pulses = 0, modelled = 0;
      int unsigned agree = 0;
      longint open_until = -1, pending_until = -1;
      longint t0_sec, t0_ns;
      logic [31:0] count, irq;
      bit prev_refused = 0;
      bit empty[];
      cfg.period_ns = 10000;
      cfg.win_offset = 120;
      cfg.win_length = 2048;
      cfg.comp_bins = 65;
      cfg.gauge = 8;
      setup_chirp_scene(cfg, 1.0);
      reset_block(8);
      reg_write(RegLaunchMode, 32'h1);
      load_interpolator(cfg.mf_set);
      load_chirp_reference(cfg);
      write_latencies();
      write_shadow(cfg);

      // Set the addend to 1.905669 ns before arming, each write after the resynchronization of the one before
      reg_poll(RegStatus, 32'h1 << 10, 0, 2000, "STATUS.STEP_BUSY before the addend");
      reg_write(RegAddendNs, 1);
      reg_poll(RegStatus, 32'h1 << 10, 0, 2000, "STATUS.STEP_BUSY before the addend fraction");
      reg_write(RegAddendFrac, 32'hE7D9_F296);
      reg_write(RegIrqStatus, 32'hFFFF_FFFF);
      reg_write(RegCntWinOverlap, 0);
      enable_and_arm(20000, t0_sec, t0_ns);
      wait_launch(launches - 1);
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      wait_cycles(12000);
      drain();
      launches = env.launch_pin.rises.size() - arm_launch;

      // Decide every launch by the window rule, and model it in launch order
      for (int k = 0; k < int'(launches); k++) begin
        longint c0 = window_slot(k, cfg);
        longint launch_pos = env.launch_pin.rises[arm_launch + k] - longint'(env.ser_latency);
        longint event_cycle = launch_pos >>> 3;
        bit accepted = c0 >= open_until && event_cycle >= pending_until;
        jd_trace tr = trace_of(k);
        jd_expected exp;
        if (accepted == env.model.accepts_launch(cfg, env.cycle_r, launch_pos)) agree++;
        else check(0, $sformatf("launch %0d: the model and the window rule disagree", k));
        $display("launch %0d: event cycle %0d, window slot %0d, %s", k, event_cycle - env.cycle_r,
                 c0 - env.cycle_r, accepted ? "opens" : "refused");
        if (!accepted) begin
          env.model.refuse_launch(cfg, env.cycle_r, launch_pos);
          check(tr == null, $sformatf("refused launch %0d has a trace", k));
          refused++;
          prev_refused = 1;
          continue;
        end
        open_until = c0 + 2 * longint'(cfg.open_length());
        pending_until = c0;
        exp = env.model_launch(cfg, launch_pos, empty);
        modelled++;
        if (tr == null) begin
          check(0, $sformatf("accepted launch %0d has no trace", k));
          prev_refused = 0;
          continue;
        end
        traces++;
        env.sb.compare(tr, exp, k, env.front.align);
        if (prev_refused) begin
          check(tr.stream_invalid == cfg.win_length,
                $sformatf("launch %0d after a refused one: %0d streamer-invalidated bins, expected %0d", k,
                          tr.stream_invalid, cfg.win_length));
          if (tr.stream_invalid == cfg.win_length) stale_pulses++;
        end
        prev_refused = 0;
        $display("[%0d] launch %0d: %s", env.cycle, k, tr.describe());
      end
      check(refused >= 2, $sformatf("only %0d launches refused, the addend did not take", refused));
      check(stale_pulses >= 1, "no stale pulse after a refusal");
      reg_read(RegCntWinOverlap, count);
      check(count == refused, $sformatf("CNT_WIN_OVERLAP %0d, expected %0d", count, refused));
      reg_read(RegIrqStatus, irq);
      check(irq[IrqWinOverlap], $sformatf("IRQ_STATUS 0x%08h without WIN_OVERLAP", irq));
      $display("chirp_refused: %0d launches, %0d refused, %0d traces, %0d pulses modelled, %0d stale pulses after a refusal, CNT_WIN_OVERLAP %0d, model and rule agree on %0d",
               launches, refused, traces, modelled, stale_pulses, count, agree);
      report_scoreboard("chirp_refused");
    endtask

    // A stretch of fiber without scatterers and without converter noise: the compressed bins there are faded
    task test_chirp_faded();
      jd_pulse_cfg cfg = chirp_cfg();
      jd_pulse_cfg cfg_of[$];
      jd_synth::span_t span;
      int unsigned pulses = 6;
      int unsigned faded = 0, least = cfg.win_length;
      longint unsigned win_faded = 0, win_faded_slack = 0;
      logic [31:0] irq;
      span.lo = fiber_of_bin(cfg, 300);
      span.hi = fiber_of_bin(cfg, 700);
      env.synth.fades.push_back(span);
      start_chirp_run(cfg, 0.0);
      disarm_after(pulses - 1, cfg);
      wait_traces(pulses, 64'(pulses + 3) * 8600);
      drain();
      cfg_of.push_back(cfg);
      check_pulses(cfg_of, pulses, 0, 0);
      for (int k = 1; k < int'(pulses); k++) begin
        jd_trace tr = trace_of(k);
        if (tr == null) continue;
        faded += tr.faded;
        if (tr.faded < least) least = tr.faded;
      end
      foreach (model_log[i]) begin
        win_faded += model_log[i].win_faded;
        win_faded_slack += model_log[i].win_faded_slack;
      end

      // The inputs from the chirp's length and the filters' reach past bin 300 up to the same reach before bin 700
      // hold no echo, and an output bin whose C inputs all lie there has none either
      $display("[%0d] chirp_faded: %0d faded bins over pulses 1 to %0d, fewest in one trace %0d", env.cycle, faded,
               pulses - 1, least);
      check(least >= 400 - cfg.chirp_bins - cfg.comp_bins - 40, $sformatf("a trace has only %0d faded bins", least));
      expect_counter(RegCntFade, "CNT_FADE", win_faded, win_faded_slack);
      reg_read(RegIrqStatus, irq);
      check(irq[IrqFade], $sformatf("IRQ_STATUS 0x%08h without FADE", irq));
      report_scoreboard("chirp_faded");
    endtask

    // Input bin of pulse k that holds the converter sample of a glint at a fiber position
    function int glint_bin(int unsigned k, jd_pulse_cfg cfg, int unsigned position);
      longint rise = env.launch_pin.rises[arm_launch + k];
      longint q = rise + longint'(env.synth.delay_bins) + longint'(position);
      longint c0 = window_slot(k, cfg);
      while (q % 4 != 0) q++;
      return int'(((q >>> 3) - c0) >>> 1);
    endfunction

    // Single full-scale samples on chosen input bins, one of them a look-ahead bin: each flags the output bins
    // whose inputs include it, in the trailer and in CNT_OVERRANGE
    task test_chirp_ovr_span();
      jd_pulse_cfg cfg = chirp_cfg();
      int unsigned inputs[4] = '{100, 400, 402, 1030};
      int unsigned pulses = 5;
      longint unsigned win_ovr = 0, win_ovr_slack = 0, win_sat = 0, win_sat_slack = 0, trailer_ovr = 0;
      logic [31:0] irq;
      foreach (inputs[i]) env.synth.glints.push_back(fiber_of_bin(cfg, inputs[i]));
      start_chirp_run(cfg, 1.0);
      disarm_after(pulses - 1, cfg);
      wait_traces(pulses, 64'(pulses + 3) * 8600);
      drain();
      check_run(cfg, pulses, 0);

      // Count the flagged outputs by the span rule, apart from the model
      for (int k = 0; k < int'(pulses); k++) begin
        jd_trace tr = trace_of(k);
        bit flagged[] = new[cfg.win_length];
        int unsigned expected = 0;
        string where = "";
        foreach (inputs[i]) begin
          int bin = glint_bin(k, cfg, fiber_of_bin(cfg, inputs[i]));
          where = {where, $sformatf(" %0d", bin)};
          for (int b = bin - int'(cfg.comp_bins) + 1; b <= bin; b++)
            if (b >= 0 && b < int'(cfg.win_length)) flagged[b] = 1;
        end
        foreach (flagged[b]) if (flagged[b]) expected++;
        if (tr == null) continue;
        trailer_ovr += tr.ovr;
        $display("pulse %0d: glints on input bins%s, %0d output bins overranged, %0d by the span rule", k, where,
                 tr.ovr, expected);
        check(tr.ovr == expected, $sformatf("pulse %0d: %0d overranged bins, %0d by the span rule", k, tr.ovr,
                                            expected));
      end
      foreach (model_log[i]) begin
        win_ovr += model_log[i].win_ovr;
        win_ovr_slack += model_log[i].win_ovr_slack;
        win_sat += model_log[i].win_sat;
        win_sat_slack += model_log[i].win_sat_slack;
      end
      check(win_ovr > 0, "the glints overranged no bin in the model");
      expect_counter(RegCntOverrange, "CNT_OVERRANGE", win_ovr, win_ovr_slack);
      expect_counter(RegCntCompSat, "CNT_COMP_SAT", win_sat, win_sat_slack);
      reg_read(RegIrqStatus, irq);
      check(irq[IrqOverrange], $sformatf("IRQ_STATUS 0x%08h without OVERRANGE", irq));
      $display("[%0d] chirp_ovr_span: %0d overranged bins in the trailers, %0d in the model", env.cycle, trailer_ovr,
               win_ovr);
      report_scoreboard("chirp_ovr_span");
    endtask

    // Reset while a pulse is inside the compressor and its trace on the stream, with the partners reset, then
    // arm again without reloading H or the matched filter, which a reset keeps
    task test_chirp_reset_midblock();
      jd_pulse_cfg cfg = chirp_cfg();
      longint t0_sec, t0_ns;
      longint c0;
      int unsigned first;
      int unsigned traces_after;
      cfg.win_length = 2048;
      start_chirp_run(cfg, 1.0);
      wait_traces(2, 40000);
      wait_launch(2);

      // Output bin 300 of pulse 2 leaves the compressor while input bin 1,964 fills its fourth block
      c0 = window_slot(2, cfg);
      while (longint'(env.cycle) < c0 + 91 + longint'(CompLatency) + 600) wait_cycles(1);
      check(env.sink.in_frame(), "no trace on the stream when the reset came");
      $display("[%0d] reset %0d cycles after the window of pulse 2 opened, partners reset too", env.cycle,
               longint'(env.cycle) - c0);
      reset_block(10, 1);

      // Start an access in the first cycle after reset
      @(negedge bus.clk);
      first = env.apb.push(0, RegId, 32'h0, 4'h0);
      while (env.apb.completed < first) @(posedge bus.clk);
      check(longint'(env.apb.done_cycle) - 2 == env.cycle_r,
            $sformatf("the first access set up in cycle R + %0d, not R", longint'(env.apb.done_cycle) - 2 -
                      env.cycle_r));
      check(env.apb.last_rdata == IdValue && !env.apb.last_err, "ID wrong in the first cycle after reset");
      reg_expect(RegStatus, 32'h1, 32'h1 | (32'h1 << StatusLaunchMode));

      // Run again on the H set and matched filter loaded before the reset
      reg_write(RegLaunchMode, 32'h1);
      write_latencies();
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      wait_traces(arm_trace + 3, 60000);
      drain();
      traces_after = env.sink.traces.size() - arm_trace;
      check(env.sink.truncated == 1, $sformatf("%0d frames cut by resets, expected 1", env.sink.truncated));
      check(traces_after == env.launch_pin.rises.size() - arm_launch,
            $sformatf("%0d traces after the reset for %0d launches", traces_after,
                      env.launch_pin.rises.size() - arm_launch));
      check_run(cfg, 3, 0);
      report_scoreboard("chirp_reset_midblock");
    endtask

    task run_chirp_test(string name, output bit found);
      found = 1;
      case (name)
        "chirp_smoke": test_chirp_smoke();
        "chirp_phase": test_chirp_phase();
        "chirp_throughput": test_chirp_throughput();
        "chirp_points": test_chirp_points();
        "chirp_midtrace": test_chirp_midtrace();
        "chirp_refused": test_chirp_refused();
        "chirp_faded": test_chirp_faded();
        "chirp_ovr_span": test_chirp_ovr_span();
        "chirp_reset_midblock": test_chirp_reset_midblock();
        default: found = 0;
      endcase
    endtask
