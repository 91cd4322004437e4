// Gauge filter and trace packer tests

    // Fiber position of the scatterer seen by bin b
    function int unsigned fiber_of_bin(jd_pulse_cfg cfg, int unsigned b);
      return 4 * cfg.win_offset + 16 * b - ser_latency - env.synth.delay_bins;
    endfunction

    function void add_tone(jd_pulse_cfg cfg, int unsigned bin, real amplitude, real cycles_per_pulse,
                           real phase);
      jd_synth::tone_t tone;
      tone.position = fiber_of_bin(cfg, bin);
      tone.amplitude = amplitude;
      tone.cycles_per_pulse = cycles_per_pulse;
      tone.phase = phase;
      env.synth.tones.push_back(tone);
    endfunction

    function void add_fade(jd_pulse_cfg cfg, int unsigned first_bin, int unsigned last_bin);
      jd_synth::span_t span;
      span.lo = fiber_of_bin(cfg, first_bin);
      span.hi = fiber_of_bin(cfg, last_bin);
      env.synth.fades.push_back(span);
    endfunction

    // Draw the backscatter for cfg's window
    function void build_scene(jd_pulse_cfg cfg, real noise);
      env.synth.gate_bins = cfg.gate_bins;
      env.synth.fiber_bins = fiber_of_bin(cfg, cfg.win_length) + 1024;
      env.synth.build();
      env.adc.noise_codes = noise;
    endfunction

    function jd_pulse_cfg make_cfg(int unsigned gauge, int unsigned out_mode, int unsigned hp_k,
                                   int unsigned avg_log2, int unsigned out_shift);
      jd_pulse_cfg cfg = new();
      cfg.period_ns = 10000;
      cfg.win_offset = 64;
      cfg.win_length = 1024;
      cfg.state_base = 64'h02_4000_0000;
      cfg.fade_thresh = 10000;
      cfg.gate_bins = 60;
      cfg.gauge = gauge;
      cfg.out_mode = out_mode;
      cfg.hp_k = hp_k;
      cfg.avg_log2 = avg_log2;
      cfg.out_shift = out_shift;
      return cfg;
    endfunction

    // Every gauge length, output mode, averaging length and a spread of shifts, one set per pulse
    task test_gauge();
      int unsigned sets[18][5] = '{
          '{1, 0, 4, 0, 0},
          '{1, 0, 4, 1, 2},
          '{1, 1, 4, 2, 4},
          '{1, 1, 4, 3, 6},
          '{2, 2, 0, 4, 0},
          '{2, 2, 0, 0, 3},
          '{2, 1, 0, 1, 8},
          '{2, 0, 16, 2, 12},
          '{255, 0, 16, 0, 9},
          '{255, 1, 10, 4, 5},
          '{255, 1, 10, 4, 7},
          '{255, 2, 10, 3, 1},
          '{256, 2, 8, 1, 0},
          '{256, 1, 0, 0, 8},
          '{256, 1, 0, 2, 0},
          '{256, 0, 12, 4, 20},
          '{256, 0, 12, 2, 31},
          '{1, 1, 0, 0, 0}
      };
      jd_pulse_cfg cfg = make_cfg(sets[0][0], sets[0][1], sets[0][2], sets[0][3], sets[0][4]);
      add_tone(cfg, 500, 0.8, 0.07, 0.3);
      add_tone(cfg, 620, 2.5, 0.013, 1.1);
      add_fade(cfg, 700, 760);
      build_scene(cfg, 1.0);
      start_run(cfg, "gauge");
      for (int i = 1; i < $size(sets); i++)
        apply_cfg(make_cfg(sets[i][0], sets[i][1], sets[i][2], sets[i][3], sets[i][4]));
      wait_pulses($size(sets) + 1, 64'($size(sets) + 4) * 5400);
      end_run();
      check_gauge_run("gauge");
      check(totals.pulses >= $size(sets), "not every set reached a pulse");
      check(totals.faded != 0, "no faded bin in the run");
    endtask

    // Cycle of the n-th read of burst k in the run so far
    function longint read_cycle(jd_pulse_cfg cfg, int unsigned k, int unsigned n);
      longint unsigned addr = cfg.state_base + 512 * longint'(k);
      if (!reads.exists(addr) || reads[addr].size() <= n) return -1;
      return longint'(reads[addr][n].cycle);
    endfunction

    // One arming of the DR-2 case: the first set, then the second from pulse 6
    task dr2_run(string label, jd_pulse_cfg first, jd_pulse_cfg second, longint unsigned pulses);
      env.synth.pulse_count = 0;
      env.synth.laser_phase = 0.0;
      start_run(first, label);
      wait_pulses(5, 64'(8) * 5400);
      apply_cfg(second);
      wait_pulses(pulses, 64'(pulses + 4) * 5400);
      end_run();
      check_gauge_run(label);
    endtask

    // Counts of the bad-pair checks of one arming
    typedef struct {
      int unsigned own_bad;
      int unsigned late_partner;
      int unsigned faded_partner;
      int unsigned exposed;
      int unsigned recovered;
      int unsigned errors;
    } dr2_counts_t;

    // Compare every written y and sample of the last arming with the chained model. A bad bin, or a good bin with a
    // bad partner, must give the invalid code and keep y0.
    function dr2_counts_t check_bad_pairs(string label, jd_gauge_pulse chain[], int y_before[][]);
      dr2_counts_t counts = '{default: 0};
      int recover_until[];
      foreach (chain[n]) begin
        jd_gauge_pulse exp = chain[n];
        int gauge = int'(exp.cfg.gauge);
        int span = exp.cfg.hp_k == 0 ? chain.size() : 1 << exp.cfg.hp_k;
        jd_trace tr;
        if (trace_of[n] < 0) begin
          check(0, $sformatf("%s pulse %0d: no trace", label, n));
          continue;
        end
        tr = env.sink.traces[trace_of[n]];
        if (tr.host_lost != 0 || tr.samples.size() != exp.value.size()) begin
          check(0, $sformatf("%s pulse %0d: %0d samples, %0d lost to the host", label, n, tr.samples.size(),
                             tr.host_lost));
          continue;
        end
        if (recover_until.size() != exp.value.size()) recover_until = new[exp.value.size()];
        foreach (exp.value[b]) begin
          jd_gauge_in_t in = inputs[n][b];
          bit good = in.hit && !in.faded;
          bit partner_late = b >= gauge && !inputs[n][b-gauge].hit;
          bit partner_faded = b >= gauge && inputs[n][b-gauge].hit && inputs[n][b-gauge].faded;
          int y_got = hp_written[n][b];
          int y_keep = in.hit ? y_before[n][b] : 0;
          int value = int'(tr.samples[b]);

          // Chained model
          if (y_got != exp.hp[b] || value != exp.value[b]) begin
            counts.errors++;
            if (counts.errors <= 6)
              check(0, $sformatf("%s pulse %0d bin %0d: y %0d sample %0d, chained model y %0d sample %0d", label, n,
                                 b, y_got, value, exp.hp[b], exp.value[b]));
          end
          if (exp.reinit) continue;

          // Bad bin
          if (!good) begin
            counts.own_bad++;
            check(value == -32768 && y_got == y_keep,
                  $sformatf("%s pulse %0d bin %0d: bad bin (hit %0d faded %0d) gave sample %0d y %0d, expected %0d and y %0d",
                            label, n, b, in.hit, in.faded, value, y_got, -32768, y_keep));
            continue;
          end

          // Good bin with a bad partner
          if (partner_late || partner_faded) begin
            string kind = "faded";
            if (partner_late) begin
              counts.late_partner++;
              kind = "late";
            end else begin
              counts.faded_partner++;
            end
            if (partner_late && in.step != 0) counts.exposed++;
            if (partner_late) recover_until[b] = n + span;
            check(value == -32768 && y_got == y_keep,
                  $sformatf("%s pulse %0d bin %0d: partner bin %0d %s gave sample %0d y %0d, expected %0d and y %0d",
                            label, n, b, b - gauge, kind, value, y_got, -32768, y_keep));
            continue;
          end

          // Pulses after a late partner
          if (n <= recover_until[b] && value != -32768) counts.recovered++;
        end
      end
      if (counts.errors > 6) check(0, $sformatf("%s: %0d bins differ from the chained model in all", label, counts.errors));
      $display("%s: chained model, %0d bad bins, %0d good bins with a late partner (%0d with a non-zero step), %0d with a faded partner, %0d unflagged outputs within 2^k pulses after a late partner, %0d mismatches",
               label, counts.own_bad, counts.late_partner, counts.exposed, counts.faded_partner, counts.recovered,
               counts.errors);
      return counts;
    endfunction

    // Late bursts and faded bins against a run without the bursts, stimulus identical in both
    task test_dr2();
      jd_pulse_cfg cfg = make_cfg(8, 1, 0, 0, 4);
      jd_pulse_cfg first, second;
      jd_gauge_pulse ref_results[];
      jd_gauge_pulse ref_chain[];
      jd_gauge_pulse chain[];
      int y_before[][];
      dr2_counts_t counts;
      int unsigned hp_k;
      int unsigned model_differs = 0;
      shortint ref_samples[][$];
      longint ref_r;
      int unsigned pulses = 11;
      int unsigned late_pulse[2] = '{3, 9};
      int unsigned late_burst[2] = '{10, 20};
      int unsigned compared = 0, flagged = 0, late_bins = 0, fade_bins = 0;
      longint window_at[2];
      longint latency[2];
      shortint ref_x[$];
      shortint ref_y[$];
      longint ref_start;
      longint shift;
      longint unsigned codes_compared = 0, codes_differ = 0;
      if (!$value$plusargs("hp_k=%d", hp_k)) hp_k = 0;
      void'($value$plusargs("pulses=%d", pulses));

      // Strain rate in bypass, or y itself with the high-pass on so that an offset in the state reaches the trace
      if (hp_k == 0) begin
        first = make_cfg(8, 1, 0, 0, 4);
        second = make_cfg(64, 1, 0, 2, 6);
      end else begin
        first = make_cfg(8, 0, hp_k, 0, 8);
        second = make_cfg(64, 0, hp_k, 2, 8);
      end
      $display("dr2: k = %0d, %0d pulses", hp_k, pulses);

      // Tones next to the late bursts, a dead region and no per-pulse randomness
      env.synth.laser_step_rad = 0.0;
      add_tone(cfg, 356, 1.2, 0.09, 0.0);
      add_tone(cfg, 676, 1.6, 0.05, 0.7);
      add_fade(cfg, 840, 900);
      build_scene(cfg, 0.0);
      env.mem.rd_lat_min = 300;
      env.mem.rd_lat_max = 300;
      env.mem.b_lat_min = 20;
      env.mem.b_lat_max = 20;

      // Reference run without the latency bursts, with its converter codes logged
      env.adc_log_x.delete();
      env.adc_log_y.delete();
      env.record_adc = 1;
      dr2_run("dr2 reference", first, second, pulses);
      env.record_adc = 0;
      chain_model(ref_chain, y_before);
      void'(check_bad_pairs("dr2 reference", ref_chain, y_before));
      ref_x = env.adc_log_x;
      ref_y = env.adc_log_y;
      ref_start = env.adc_log_start - 8 * env.cycle_r;
      ref_results = results;
      ref_samples = new[totals.pulses];
      foreach (ref_samples[n])
        if (trace_of[n] >= 0) ref_samples[n] = env.sink.traces[trace_of[n]].samples;
      ref_r = env.cycle_r;

      // Place each burst on the read of its burst, long enough to pass the bin's request
      foreach (late_pulse[i]) begin
        jd_pulse_cfg pcfg = cfg_of(late_pulse[i]);
        longint ar = read_cycle(pcfg, late_burst[i], late_pulse[i] - 1);
        longint request = window_start(late_pulse[i], pcfg) + 64 * longint'(late_burst[i]) + 92;
        check(ar > 0, $sformatf("no read of burst %0d for pulse %0d in the reference run", late_burst[i], late_pulse[i]));
        window_at[i] = ar - ref_r;
        latency[i] = request - ar + 120;
        $display("latency burst %0d: read of burst %0d for pulse %0d at R + %0d, latency %0d cycles", i,
                 late_burst[i], late_pulse[i], window_at[i], latency[i]);
      end

      // Same run with the bursts
      env.sink.traces.delete();
      for (int i = 0; i < 2; i++) begin
        jd_axi_mem::window_t w;
        w.start = 0;
        w.stop = 0;
        w.latency = int'(latency[i]);
        env.mem.lat_windows.push_back(w);
      end
      env.adc_log_x.delete();
      env.adc_log_y.delete();
      env.record_adc = 1;
      fork
        dr2_run("dr2 with bursts", first, second, pulses);
        begin
          while (env.cycle_r <= ref_r) @(posedge bus.clk);
          foreach (window_at[i]) begin
            env.mem.lat_windows[i].start = longint'(env.cycle_r + window_at[i]);
            env.mem.lat_windows[i].stop = longint'(env.cycle_r + window_at[i] + 1);
          end
        end
      join
      env.record_adc = 0;

      // Both armings see the same converter codes relative to their reset release
      shift = (env.adc_log_start - 8 * env.cycle_r - ref_start) / 4;
      foreach (ref_x[i]) begin
        longint j = longint'(i) - shift;
        if (j < 0 || j >= longint'(env.adc_log_x.size())) continue;
        codes_compared++;
        if (ref_x[i] != env.adc_log_x[j] || ref_y[i] != env.adc_log_y[j]) codes_differ++;
      end
      $display("dr2: %0d converter codes compared between the armings, %0d differ, release cycles %0d and %0d",
               codes_compared, codes_differ, ref_r, env.cycle_r);
      check(codes_compared >= 64'(pulses) * 5333 * AdcLanes, "too few converter codes logged in both armings");
      check(codes_differ == 0, "the armings saw different converter codes");

      // Bad pairs and the pulses after them against the chained model
      chain_model(chain, y_before);
      counts = check_bad_pairs("dr2 with bursts", chain, y_before);
      check(counts.late_partner != 0, "no good bin had a late partner");
      check(counts.faded_partner != 0, "no good bin had a faded partner");
      check(counts.exposed != 0, "every bin with a late partner had a step of 0");
      check(counts.recovered != 0, "no unflagged output after a late partner");
      if (hp_k != 0)
        check(pulses > late_pulse[1] + (1 << hp_k),
              $sformatf("%0d pulses end within 2^%0d pulses of the last burst", pulses, hp_k));

      // Every unflagged output equals the reference where the model gives both runs the same value
      check(totals.pulses == ref_results.size(), $sformatf("%0d pulses against %0d in the reference", totals.pulses,
                                                           ref_results.size()));
      for (int n = 0; n < int'(totals.pulses) && n < ref_samples.size(); n++) begin
        int errors = 0;
        if (trace_of[n] < 0 || ref_samples[n].size() == 0) continue;
        late_bins += results[n].stream_count;
        fade_bins += results[n].faded_count;
        foreach (ref_samples[n][b]) begin
          shortint got = env.sink.traces[trace_of[n]].samples[b];
          if (got == -32768) begin
            if (ref_samples[n][b] != -32768) flagged++;
            continue;
          end
          if (chain[n].value[b] != ref_chain[n].value[b]) begin
            model_differs++;
            continue;
          end
          compared++;
          if (got != ref_samples[n][b]) begin
            errors++;
            if (errors <= 4)
              check(0, $sformatf("pulse %0d bin %0d: %0d with the bursts, %0d without", n, b, got, ref_samples[n][b]));
          end
        end
        if (errors > 4) check(0, $sformatf("pulse %0d: %0d outputs differ from the reference in all", n, errors));
      end
      $display("dr2: %0d late bins, %0d faded bins, %0d outputs flagged only with the bursts, %0d unflagged outputs equal to the reference, %0d where the model expects a change",
               late_bins, fade_bins, flagged, compared, model_differs);
      if (hp_k == 0) check(model_differs == 0, "the bursts changed an unflagged output with the high-pass bypassed");
      else check(model_differs != 0, "the bursts left no change in the high-pass state");
      foreach (late_pulse[i])
        check(results[late_pulse[i]].stream_count != 0, $sformatf("latency burst %0d made no bin of pulse %0d late", i,
                                                                   late_pulse[i]));
      check(fade_bins != 0, "no faded bin");
      check(flagged != 0, "no output flagged by the bursts");
    endtask

    // High-pass bypassed, y held at both limits, strain rate must still be the step
    task test_saturation();
      jd_pulse_cfg cfg = make_cfg(64, 1, 0, 0, 8);
      int unsigned pulses = 8;
      int unsigned at_limit = 0, tone_bins = 0;
      longint max_hp = (longint'(1) << 29) - 1;
      add_tone(cfg, 400, 2.0, 0.01, 1.3);
      build_scene(cfg, 1.0);

      // Prepare y at +limit on even bins and -limit on odd bins after every write
      poke_value = new[cfg.win_length];
      foreach (poke_value[b]) poke_value[b] = (b % 2 == 0) ? int'(max_hp) : int'(-max_hp - 1);
      poke_mode = POKE_SATURATE;
      start_run(cfg, "strain saturation");
      wait_pulses(pulses, 64'(pulses + 4) * 5400);
      end_run();
      check_gauge_run("strain saturation");

      // Bins pushed further into saturation keep Delta as their output
      for (int n = 1; n < int'(totals.pulses); n++) begin
        jd_gauge_pulse exp = results[n];
        if (trace_of[n] < 0) continue;
        for (int b = int'(cfg.gauge); b < int'(cfg.win_length); b++) begin
          longint y0 = poke_value[b];
          longint delta = exp.w[b] / 256;
          shortint got = env.sink.traces[trace_of[n]].samples[b];
          longint want = delta > 32767 ? 32767 : (delta < -32767 ? -32767 : delta);
          if (!exp.pair_good[b] || delta == 0) continue;
          if (!((y0 > 0 && delta > 0) || (y0 < 0 && delta < 0))) continue;
          at_limit++;
          if (b >= 400 && b < 400 + int'(cfg.gauge)) tone_bins++;
          check(longint'(got) == want, $sformatf("pulse %0d bin %0d: y at the limit, Delta %0d, output %0d", n, b,
                                                 delta, got));
          check(longint'(hp_written[n][b]) == y0, $sformatf("pulse %0d bin %0d: written y %0d, expected the limit %0d",
                                                            n, b, hp_written[n][b], y0));
        end
      end
      $display("strain saturation: %0d outputs with y at the limit and Delta pushing further, %0d of them at the tone",
               at_limit, tone_bins);
      check(at_limit >= 1000, "too few saturated bins with a step");
      check(tone_bins >= 100, "too few saturated bins at the tone");
    endtask

    // Host backpressure: overflow in mid-trace, then a stall across whole traces
    task test_hostbp();
      jd_pulse_cfg cfg = make_cfg(16, 0, 8, 1, 6);
      int unsigned pulses = 16;
      int unsigned lossy = 0;
      jd_axis_sink::window_t stall;
      add_tone(cfg, 300, 1.0, 0.05, 0.0);
      build_scene(cfg, 1.0);
      env.sink.ready_prob = 0.6;
      start_run(cfg, "hostbp");

      // First stall from the middle of trace 2 for 2.6 periods
      while (!(env.sink.traces.size() - trace_base == 2 && env.sink.in_frame())) wait_cycles(1);
      wait_cycles(40);
      stall.start = env.cycle;
      stall.stop = env.cycle + 13900;
      env.sink.stall_windows.push_back(stall);
      $display("[%0d] TREADY low until cycle %0d", env.cycle, stall.stop);

      // Second stall across five whole periods
      wait_pulses(8, 64'(12) * 5400);
      stall.start = env.cycle;
      stall.stop = env.cycle + 27000;
      env.sink.stall_windows.push_back(stall);
      $display("[%0d] TREADY low until cycle %0d", env.cycle, stall.stop);
      wait_pulses(pulses, 64'(pulses + 4) * 5400);
      wait_cycles(6000);
      end_run();
      check_gauge_run("hostbp");
      for (int i = int'(trace_base); i < env.sink.traces.size(); i++)
        if (env.sink.traces[i].host_lost != 0) lossy++;
      $display("hostbp: %0d traces with owed samples, %0d traces skipped, %0d samples lost", lossy,
               totals.skipped_traces, totals.host_lost);
      check(lossy != 0, "no trace lost samples to the host");
      check(totals.skipped_traces != 0, "no trace was skipped");
      check(env.sink.truncated == 0 && env.sink.resync_beats == 0, "stream parser lost framing");
    endtask

    // High-pass impulse prepared in the records, then quiet pulses with Delta = 0 exactly
    task test_dr8();
      jd_pulse_cfg cfg = make_cfg(1, 0, 10, 0, 0);
      int unsigned pulses;
      int unsigned k;
      int fd;
      int unsigned outside = 0, stuck_bad = 0;
      int half;
      if (!$value$plusargs("hp_k=%d", k)) k = 10;
      if (!$value$plusargs("pulses=%d", pulses)) pulses = 200;
      half = 1 << (k - 1);

      // One period of 5336 cycles repeats the carrier and the NCO exactly, so every pulse sees the same samples
      cfg.period_ns = 10005;
      cfg.win_length = 32;
      cfg.hp_k = k;
      cfg.fade_thresh = 0;
      env.adc.source = jd_converter::SRC_ZERO;
      env.synth.simple = 1;
      use_tone = 1;

      // Impulse values across the range, the dead band edges and zero
      poke_value = '{NoPoke, 536870911, -536870912, 256000, -256000, 100000, -77777, 5000, -5000, half - 1, -half,
                     half, -half - 1, 600, -600, 1, -1, 0, 3 * half, -3 * half, 12345678, -12345678, 40 * half,
                     -40 * half, 2 * half + 1, -2 * half - 1, 7, -7, 999999, -999999, 65536, -65536};
      poke_mode = POKE_IMPULSE;
      start_run(cfg, "dr8");
      $display("[%0d] dr8: k = %0d, %0d quiet pulses of period %0d ns", env.cycle, k, pulses, cfg.period_ns);
      wait_pulses(pulses + 1, 64'(pulses + 4) * 5400);
      end_run();
      check_gauge_run("dr8");

      // Every quiet pulse has Delta = 0, so y follows the leak alone
      for (int n = 1; n < int'(totals.pulses); n++)
        for (int b = 1; b < 32; b++) begin
          check(results[n].pair_good[b], $sformatf("pulse %0d bin %0d: pair not good in a quiet run", n, b));
          check(results[n].w[b] == hp_written[n][b], $sformatf("pulse %0d bin %0d: output word %0d, y %0d", n, b,
                                                              results[n].w[b], hp_written[n][b]));
        end

      // Distance from the exact-arithmetic decay stays inside the dead band
      for (int b = 1; b < 32; b++) begin
        real a = 1.0 - 1.0 / real'(1 << k);
        real exact = real'(poke_value[b]);
        for (int n = 1; n < int'(totals.pulses); n++) begin
          real diff;
          exact = exact * a;
          diff = real'(hp_written[n][b]) - exact;
          if (diff > real'(half) || diff < -real'(half)) begin
            outside++;
            if (outside <= 4)
              check(0, $sformatf("bin %0d pulse %0d: y %0d, exact decay %0.1f, outside the dead band %0d", b, n,
                                 hp_written[n][b], exact, half));
          end
        end
        if (poke_value[b] >= -half && poke_value[b] < half && hp_written[totals.pulses-1][b] != poke_value[b]) stuck_bad++;
      end
      check(stuck_bad == 0, $sformatf("%0d bins inside the dead band moved", stuck_bad));

      // Export y for the SciPy check
      if (dump_dir != "") begin
        void'($system({"mkdir -p ", dump_dir}));
        fd = $fopen({dump_dir, "/hp_decay.txt"}, "w");
        check(fd != 0, {"cannot write ", dump_dir, "/hp_decay.txt"});
        if (fd != 0) begin
          $fdisplay(fd, "# k pulses, then one line per bin: y after the impulse, then y written by each quiet pulse");
          $fdisplay(fd, "%0d %0d", k, totals.pulses - 1);
          for (int b = 1; b < 32; b++) begin
            string line = $sformatf("%0d", poke_value[b]);
            for (int n = 1; n < int'(totals.pulses); n++) line = {line, $sformatf(" %0d", hp_written[n][b])};
            $fdisplay(fd, "%s", line);
          end
          $fclose(fd);
          $display("[%0d] y sequences written to %s/hp_decay.txt", env.cycle, dump_dir);
        end
      end
      $display("dr8: k = %0d, %0d quiet pulses run, %0d values outside the dead band", k, totals.pulses - 1, outside);
    endtask

    task run_test(string name);
      case (name)
        "gauge": test_gauge();
        "dr2": test_dr2();
        "saturation": test_saturation();
        "hostbp": test_hostbp();
        "dr8": test_dr8();
        default: check(0, {"unknown test ", name});
      endcase
    endtask
