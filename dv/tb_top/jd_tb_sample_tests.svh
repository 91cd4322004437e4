// Sample-path tests

    localparam int unsigned IrqWinOverlapBit = 26;
    localparam int unsigned MaxUnsettledBins = 27;
    localparam int unsigned FilterReach = 53;

    // Image rejection of the sample path for a band-limited echo, from its specification
    localparam real ImageRejectionDb = 80.0;

    // Slot cycle at which the window of launch k since the arming opens
    function longint window_slot(int unsigned k, jd_pulse_cfg cfg);
      longint launch_pos = env.launch_pin.rises[arm_launch + k] - longint'(env.ser_latency);
      longint c0 = (launch_pos + 4 * longint'(cfg.win_offset)) >>> 3;
      if (((c0 - env.cycle_r) % 2) != 0) c0--;
      return c0;
    endfunction

    // Tag of the first record written since the arming, which belongs to launch 0
    function tag_t first_tag();
      for (int i = int'(arm_write); i < env.mem.wr_log.size(); i++) return env.mem.wr_log[i].data[0][5:2];
      return '0;
    endfunction

    // A time base running 1.6 % fast makes the period 5,247.5 cycles against a window of 5,248, so windows either
    // follow each other without a gap or would overlap by one slot. With +win_pending=1 a 32-bin window starts
    // 5,250 cycles after its launch and the time base runs 2 % fast, so every second launch finds a window pending.
    task test_win_overlap();
      jd_pulse_cfg cfg = base_cfg();
      int unsigned launches = 12;
      int unsigned expect_refused = 0, refused_seen = 0, accepted_seen = 0, stale_pulses = 0, normal_pulses = 0;
      int unsigned gapless = 0;
      int unsigned writes_bad = 0;
      bit accepted[];
      bit prev_refused[];
      longint open_until = -1;
      longint t0_sec, t0_ns;
      logic [31:0] count, irq;
      tag_t tag0;
      int unsigned bursts;
      int unsigned written[][];
      bit pending_case;
      longint pending_until = -1;
      if (!$value$plusargs("win_pending=%d", pending_case)) pending_case = 0;

      // Window that fits the 10 us period at the nominal addend with the least margin
      cfg.period_ns = 10000;
      cfg.win_offset = pending_case ? 10500 : 120;
      cfg.win_length = pending_case ? 32 : 2624;
      cfg.gauge = 8;
      bursts = cfg.win_length / 32;
      setup_scene(cfg, 1.0);
      reset_block(8);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      write_shadow(cfg);

      // Set the addend to 1.905669 or 1.9125 ns before arming, because it cannot change while armed.
      // Wait out each resynchronization first, because an addend write is refused while STEP_BUSY is set.
      reg_poll(RegStatus, 32'h1 << 10, 0, 2000, "STATUS.STEP_BUSY before the addend");
      reg_write(RegAddendNs, 1);
      reg_poll(RegStatus, 32'h1 << 10, 0, 2000, "STATUS.STEP_BUSY before the addend fraction");
      reg_write(RegAddendFrac, pending_case ? 32'hE999_999A : 32'hE7D9_F296);
      reg_write(RegIrqStatus, 32'hFFFF_FFFF);
      reg_write(RegCntWinOverlap, 0);
      enable_and_arm(20000, t0_sec, t0_ns);

      // Run the interrupt protocol on the refusals while the launches go on
      if ($test$plusargs("irq_protocol")) irq_group('{IrqWinOverlapBit}, '{"WIN_OVERLAP"}, -1, 40000);
      wait_launch(launches - 1);

      // Disarm, then let the last window close before the drain
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      wait_cycles(12000);
      drain();
      wait_cycles(2000);
      launches = env.launch_pin.rises.size() - arm_launch;
      $display("[%0d] %0d launches since the arming", env.cycle, launches);

      // Expected refusals from the window rule, launch by launch
      accepted = new[launches];
      prev_refused = new[launches];
      for (int k = 0; k < int'(launches); k++) begin
        longint c0 = window_slot(k, cfg);
        longint event_cycle = (env.launch_pin.rises[arm_launch + k] - longint'(env.ser_latency)) >>> 3;
        accepted[k] = c0 >= open_until && event_cycle >= pending_until;
        prev_refused[k] = k > 0 && !accepted[k-1];
        if (accepted[k] && c0 == open_until) gapless++;
        if (accepted[k]) begin
          open_until = c0 + 2 * longint'(cfg.win_length);
          pending_until = c0;
        end else begin
          expect_refused++;
        end
        $display("launch %0d: event cycle %0d, window slot %0d, %s", k, event_cycle - env.cycle_r,
                 c0 - env.cycle_r, accepted[k] ? "opens" : "refused");
      end
      check(expect_refused >= 2, $sformatf("only %0d launches should be refused, the addend did not take", expect_refused));
      if (!pending_case) check(gapless >= 2, $sformatf("only %0d windows open right after the previous one", gapless));

      // A trace for every accepted launch and none for a refused one
      for (int k = 0; k < int'(launches); k++) begin
        jd_trace tr = trace_of(k);
        if (!accepted[k]) begin
          check(tr == null, $sformatf("refused launch %0d has a trace", k));
          refused_seen++;
          continue;
        end
        if (tr == null) begin
          check(0, $sformatf("accepted launch %0d has no trace", k));
          continue;
        end
        accepted_seen++;
        check(tr.samples.size() == cfg.win_length, $sformatf("launch %0d: %0d samples", k, tr.samples.size()));
        if (k == 0) begin
          check(tr.other_invalid == cfg.win_length, $sformatf("launch 0: %0d bins invalid, all expected", tr.other_invalid));
        end else if (prev_refused[k]) begin

          // The records still hold the tag of the launch before the refused one, so every bin is stale
          check(tr.stream_invalid == cfg.win_length,
                $sformatf("launch %0d after a refused one: %0d streamer-invalidated bins, expected %0d", k,
                          tr.stream_invalid, cfg.win_length));
          if (tr.stream_invalid == cfg.win_length) stale_pulses++;
        end else begin

          // A launch whose predecessor had its window is served as usual
          check(tr.stream_invalid == 0 && tr.other_invalid < cfg.win_length / 4,
                $sformatf("launch %0d after an accepted one: %0d streamer-invalidated and %0d other invalid bins", k,
                          tr.stream_invalid, tr.other_invalid));
          if (tr.stream_invalid == 0 && tr.other_invalid < cfg.win_length / 4) normal_pulses++;
        end
        foreach (tr.samples[b])
          if (k == 0 || prev_refused[k])
            if (tr.samples[b] != -32768) begin
              check(0, $sformatf("launch %0d bin %0d: output %0d from a bin without a valid record", k, b,
                                 tr.samples[b]));
              break;
            end
        $display("[%0d] launch %0d: %s", env.cycle, k, tr.describe());
      end

      // Every record written once per accepted launch, never for a refused one
      tag0 = first_tag();
      written = new[launches];
      foreach (written[k]) written[k] = new[bursts];
      for (int i = int'(arm_write); i < env.mem.wr_log.size(); i++) begin
        longint offset = longint'(env.mem.wr_log[i].addr) - longint'(cfg.state_base);
        int unsigned n = int'(tag_t'(env.mem.wr_log[i].data[0][5:2] - tag0));
        if (offset < 0 || offset / 512 >= bursts) begin
          writes_bad++;
          continue;
        end
        for (int k = int'(n); k < int'(launches); k += 16) written[k][offset/512]++;
      end
      for (int k = 0; k < int'(launches); k++)
        for (int j = 0; j < int'(bursts); j++)
          if (written[k][j] != (accepted[k] ? 1 : 0)) begin
            writes_bad++;
            if (writes_bad <= 5)
              check(0, $sformatf("launch %0d burst %0d written %0d times, %s", k, j, written[k][j],
                                 accepted[k] ? "accepted" : "refused"));
          end
      check(writes_bad == 0, $sformatf("%0d bursts written other than once per accepted launch", writes_bad));

      check(stale_pulses >= 1, "no stale pulse after a refusal");
      if (!pending_case) check(normal_pulses >= 1, "no normal pulse after an acceptance");

      // Counter and interrupt
      reg_read(RegCntWinOverlap, count);
      check(count == expect_refused, $sformatf("CNT_WIN_OVERLAP %0d, expected %0d", count, expect_refused));
      reg_read(RegIrqStatus, irq);
      check(irq[IrqWinOverlapBit], $sformatf("IRQ_STATUS 0x%08h without WIN_OVERLAP", irq));
      $display("win_overlap: %0d launches, %0d refused, %0d traces, %0d without a gap, %0d stale pulses after a refusal, %0d normal pulses, CNT_WIN_OVERLAP %0d",
               launches, refused_seen, accepted_seen, gapless, stale_pulses, normal_pulses, count);
    endtask

    // Bins of a pulse whose oldest filter sample precedes the increment change in port cycle c_change
    function int unsigned unsettled_bins(longint c0, longint c_change);
      longint lead = c0 - c_change;
      if (lead >= longint'(FilterReach)) return 0;
      return int'((longint'(FilterReach) - 1 - lead) / 2) + 1;
    endfunction

    // A new NCO increment applied to a pulse, with its window early or late after its launch
    task test_nco_retune();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg retuned;
      jd_pulse_cfg cfg_of[$];
      pulse_records_t recs[];
      int unsigned pulses = 7;
      int unsigned changed = 3;
      int unsigned offset;
      int unsigned zero_bad = 0, sample_bad = 0, head_bad = 0, compared = 0, faded_head = 0, kept_head = 0;
      int unsigned unsettled;
      int unsigned records_bad = 0;
      longint c_change, c0_retuned, previous_end;
      real keep_xr[], keep_xi[], keep_yr[], keep_yi[];
      longint unsigned model_faded = 0, model_slack = 0;
      longint t0_sec, t0_ns;
      logic [31:0] fade_count;
      real peak = 0.0;
      if (!$value$plusargs("win_offset=%d", offset)) offset = 0;
      cfg.win_offset = offset;
      cfg.win_length = 1024;
      cfg.gauge = 8;
      cfg.out_mode = 1;
      retuned = cfg.copy();
      retuned.nco_inc = 32'h3100_0000;

      // Backscatter along the whole period, so the samples ahead of each launch hold the previous pulse's far end
      setup_scene(cfg, 1.0);
      env.synth.fiber_bins = longint'(cfg.period_ns) * 1000 * 32 / 7500 + 2048;
      env.synth.build();
      reset_block(8);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      write_shadow(cfg);
      reg_write(RegCntFade, 0);
      enable_and_arm(20000, t0_sec, t0_ns);
      apply_after(changed - 2, retuned);
      wait_traces(arm_trace + pulses, 64'(pulses + 3) * 8600);
      drain();
      for (int k = 0; k < int'(pulses); k++) cfg_of.push_back(k < int'(changed) ? cfg : retuned);
      period_of = cfg_of;
      collect_records(cfg, pulses, recs);

      // Model every pulse and compare its trace and phase steps
      // Locate the increment change, which comes at the cycle before the launch because the window
      // of the pulse before has closed by then
      c0_retuned = window_slot(changed, retuned);
      c_change = ((env.launch_pin.rises[arm_launch + changed] - longint'(env.ser_latency)) >>> 3) - 1;
      previous_end = window_slot(changed - 1, cfg) + 2 * longint'(cfg.win_length);
      check(previous_end <= c_change, "the retuned launch came inside the previous window");
      unsettled = unsettled_bins(c0_retuned, c_change);
      $display("nco_retune: window opens %0d cycles after the increment change, %0d bins unsettled",
               c0_retuned - c_change, unsettled);

      for (int k = 0; k < int'(pulses); k++) begin
        jd_expected exp;
        real xr[], xi[], yr[], yi[];
        bit stream_bad[];
        int unsigned bad;
        stream_bad = new[0];
        check_pulse(k, trace_of(k), cfg_of[k], stream_bad, exp, xr, xi, yr, yi,
                    k + 1 < int'(pulses) ? cfg_of[k + 1] : null);
        model_faded += exp.win_faded;

        // Check the records of the pulses before and after the retuned one against the model
        if (k != int'(changed)) begin
          check_records(k, recs, xr, xi, yr, yi, exp, stream_bad, bad);
          records_bad += bad;
        end
        model_slack += exp.win_faded_slack;

        // Keep the retuned pulse's samples for the record checks
        if (k == int'(changed)) begin
          keep_xr = xr;
          keep_xi = xi;
          keep_yr = yr;
          keep_yi = yi;
        end
        if (k == 0) continue;
        for (int b = 0; b < int'(cfg.win_length); b++) begin
          real err;
          shortint design_step;
          if (!recs[k].seen[b] || !recs[k-1].seen[b] || recs[k].rec[b].reinit) continue;
          if (k == int'(changed) + 1 && b < int'(MaxUnsettledBins)) begin
            if (b < int'(unsettled) && recs[k].rec[b].faded) faded_head++;
            if (b >= int'(unsettled) && !recs[k].rec[b].faded) kept_head++;
            if ((b < int'(unsettled) && !recs[k].rec[b].faded) ||
                (b >= int'(unsettled) && exp.step_checked[b] && recs[k].rec[b].faded)) begin
              head_bad++;
              check(0, $sformatf("pulse %0d bin %0d: faded %0d, %0d bins unsettled before it", k, b,
                                 recs[k].rec[b].faded, unsettled));
            end
          end
          if (!exp.step_checked[b] || recs[k].rec[b].faded) continue;
          design_step = shortint'(recs[k].rec[b].phase - recs[k-1].rec[b].phase);
          err = real'(design_step) - exp.step[b];
          if (err > 32768.0) err -= 65536.0;
          if (err < -32768.0) err += 65536.0;
          err = (err < 0 ? -err : err) * 6.283185307179586 / 65536.0;
          compared++;
          if (err > peak) peak = err;
          if (err > 4.0e-3)
            check(0, $sformatf("pulse %0d bin %0d: step %0d, model %0.1f, error %0.2f mrad", k, b, design_step,
                               exp.step[b], err * 1000.0));
        end
      end

      // The retuned pulse stores zero samples in its unsettled bins and the model samples after them
      for (int b = 0; b < int'(cfg.win_length); b++) begin
        record_t r = recs[changed].rec[b];
        bit zero = r.prev_x == '0 && r.prev_y == '0;
        real got[4], want[4];
        real mag;
        if (!recs[changed].seen[b]) continue;
        if (zero != (b < int'(unsettled))) begin
          zero_bad++;
          if (zero_bad <= 3)
            check(0, $sformatf("retuned pulse %0d bin %0d: stored samples %s", changed, b,
                               zero ? "zero" : "kept"));
        end
        if (b < int'(unsettled)) continue;
        got = '{real'(r.prev_x.i), real'(r.prev_x.q), real'(r.prev_y.i), real'(r.prev_y.q)};
        want = '{keep_xr[b], keep_xi[b], keep_yr[b], keep_yi[b]};
        mag = $sqrt(want[0] * want[0] + want[1] * want[1] + want[2] * want[2] + want[3] * want[3]);
        for (int i = 0; i < 4; i++) begin
          real diff = got[i] - want[i];
          if (diff < 0) diff = -diff;

          // Allow the sample rounding and the NCO's 12-bit phase at an increment off the nominal one
          if (diff > SampleTolerance + 2.0e-3 * mag) begin
            sample_bad++;
            if (sample_bad <= 3)
              check(0, $sformatf("retuned pulse %0d bin %0d: stored sample %0d is %0.1f, model %0.2f", changed, b,
                                 i, got[i], want[i]));
          end
        end
      end
      check(zero_bad == 0 && sample_bad == 0, $sformatf("retuned pulse: %0d bins zeroed wrongly, %0d samples off",
                                                         zero_bad, sample_bad));
      check(faded_head == unsettled && head_bad == 0,
            $sformatf("pulse %0d: %0d of the %0d unsettled bins faded, %0d head bins wrong", changed + 1, faded_head,
                      unsettled, head_bad));
      check(compared >= 1000, $sformatf("only %0d steps compared", compared));

      // Fade counter, with the model's margin around the threshold
      reg_read(RegCntFade, fade_count);
      check(fade_count >= model_faded && fade_count <= model_faded + model_slack,
            $sformatf("CNT_FADE %0d, model %0d with %0d bins near the threshold", fade_count, model_faded,
                      model_slack));
      $display("nco_retune: window offset %0d, pulse %0d retuned, %0d unsettled bins, %0d head bins of pulse %0d faded and %0d kept, %0d steps compared, peak error %0.3f mrad, %0d record mismatches in the other pulses",
               offset, changed, unsettled, faded_head, changed + 1, kept_head, compared, peak * 1000.0, records_bad);
    endtask

    // Carrier phase shifts between pulses of a band-limited echo, with every bin past the echo onset turned by
    // the shift to within the image bound of the sample path specification
    task test_carrier_shift();
      jd_pulse_cfg cfg = base_cfg();
      pulse_records_t recs[];
      real shift[6] = '{0.0, 1.3, -1.9, 3.0, 0.4, -0.8};
      int unsigned pulses = 6;
      int unsigned first_clean = 0, checked = 0, bad = 0;
      int unsigned align0 = 0;
      longint t0_sec, t0_ns;
      real image_bound = 10.0 ** (-ImageRejectionDb / 20.0);
      real worst = 0.0;
      cfg.period_ns = 15000;
      cfg.win_offset = 0;
      cfg.win_length = 256;
      cfg.gate_bins = 43;

      // Gaussian pulse, no strain, no noise and no laser drift, so only the commanded shifts turn the echo. A bare
      // gate (+bare_gate) has content beyond the band that no filter can tell from the image.
      env.synth.smooth = !$test$plusargs("bare_gate");
      env.front.smooth = env.synth.smooth;
      env.synth.laser_step_rad = 0.0;
      setup_scene(cfg, 0.0);
      reset_block(8);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      write_shadow(cfg);
      env.synth.laser_phase = shift[0];
      enable_and_arm(20000, t0_sec, t0_ns);

      // Shift the carrier phase of each next launch
      for (int k = 1; k < int'(pulses); k++) begin
        wait_launch(k - 1);
        env.synth.laser_phase = shift[k];
      end
      wait_traces(arm_trace + pulses, 64'(pulses + 3) * 8000);
      drain();
      collect_records(cfg, pulses, recs);

      // Find the first bin whose filters start after the echo has risen, the same for every pulse
      for (int k = 0; k < int'(pulses); k++) begin
        longint launch_pos = env.launch_pin.rises[arm_launch + k] - longint'(env.ser_latency);
        longint c0 = window_slot(k, cfg);
        longint risen = (launch_pos + longint'(env.synth.delay_bins) + 2 * longint'(cfg.gate_bins) + 7) >>> 3;
        int unsigned align = int'(launch_pos + 4 * longint'(cfg.win_offset) - 8 * c0);
        int unsigned first = int'((risen - c0 + longint'(FilterReach) + 1) / 2);
        if (k == 0) begin
          align0 = align;
          first_clean = first;
        end
        check(align == align0 && first == first_clean,
              $sformatf("pulse %0d: alignment %0d and first clean bin %0d differ from pulse 0", k, align, first));
      end
      $display("carrier_shift: bins %0d to %0d checked, image bound %0.1f dB", first_clean, cfg.win_length - 1,
               -ImageRejectionDb);

      // Compare each pulse with the one before, turned by the shift between them
      for (int k = 1; k < int'(pulses); k++)
        for (int pol = 0; pol < 2; pol++) begin
          real turn = shift[k] - shift[k-1];
          real rc = $cos(turn), rs = $sin(turn);
          real sum_sq = 0.0, level, allow;
          int unsigned count = 0;
          for (int b = int'(first_clean); b < int'(cfg.win_length); b++) begin
            cplx_t old = pol == 0 ? recs[k-1].rec[b].prev_x : recs[k-1].rec[b].prev_y;
            sum_sq += real'(old.i) * real'(old.i) + real'(old.q) * real'(old.q);
            count++;
          end
          level = $sqrt(sum_sq / real'(count));

          // Allow the image of both pulses and the rounding of both stored samples, the older one turned
          allow = 2.0 * (rs < 0 ? -rs : rs) * image_bound * level + (1.0 + $sqrt(2.0)) * SampleTolerance;
          for (int b = int'(first_clean); b < int'(cfg.win_length); b++) begin
            cplx_t old = pol == 0 ? recs[k-1].rec[b].prev_x : recs[k-1].rec[b].prev_y;
            cplx_t now = pol == 0 ? recs[k].rec[b].prev_x : recs[k].rec[b].prev_y;
            real want_i = real'(old.i) * rc - real'(old.q) * rs;
            real want_q = real'(old.q) * rc + real'(old.i) * rs;
            real diff_i = real'(now.i) - want_i, diff_q = real'(now.q) - want_q;
            real diff = (diff_i < 0 ? -diff_i : diff_i) > (diff_q < 0 ? -diff_q : diff_q) ?
                (diff_i < 0 ? -diff_i : diff_i) : (diff_q < 0 ? -diff_q : diff_q);
            if (!recs[k].seen[b] || !recs[k-1].seen[b]) begin
              bad++;
              continue;
            end
            checked++;
            if (diff / level > worst) worst = diff / level;
            if (diff > allow) begin
              bad++;
              if (bad <= 5)
                check(0, $sformatf("pulse %0d %s bin %0d: (%0d, %0d), expected (%0.1f, %0.1f) turned by %0.2f rad, allowed %0.1f",
                                   k, pol == 0 ? "X" : "Y", b, now.i, now.q, want_i, want_q, turn, allow));
            end
          end
          $display("carrier_shift: pulse %0d %s turned by %0.2f rad, bin RMS %0.1f, allowed %0.2f", k,
                   pol == 0 ? "X" : "Y", turn, level, allow);
        end
      check(bad == 0, $sformatf("%0d bins not turned by the carrier shift", bad));
      check(checked >= 1000, $sformatf("only %0d bins compared", checked));
      $display("carrier_shift: %0d bins compared, largest deviation %0.1f dB of the bin RMS", checked,
               20.0 * $log10(worst + 1.0e-12));
    endtask

    // Converter input at or near full scale through the sample path, with the servo loop and time base running
    task test_full_scale();
      jd_pulse_cfg cfg = base_cfg();
      servo_regs_t regs;
      real rms;
      int unsigned gain;
      int unsigned pulses = 5;
      int unsigned locked_traces, first_trace, ovr_bins = 0;
      longint t0_sec, t0_ns;
      if (!$value$plusargs("rms=%f", rms)) rms = 8191.0;
      if (!$value$plusargs("trim_gain=%d", gain)) gain = 16'h4000;
      cfg.period_ns = 16000;

      // Echo at the requested level, and the trim gain that saturates the trimmed samples
      env.synth.rms_codes = rms;
      setup_scene(cfg, 1.0);
      reset_block(8);
      reg_write(RegTrimXGain, 32'(gain));
      reg_write(RegTrimYGain, 32'(gain));
      env.front.x_gain = gain;
      env.front.y_gain = gain;
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      servo_setup(regs);
      write_shadow(cfg);
      enable_and_arm(20000, t0_sec, t0_ns);
      first_trace = env.sink.traces.size();

      // Start the loop as the top-level servo tests do, with the first reference edge after the checked pulses
      servo = new();
      servo.configure(regs, ref_interval_ns, jd_servo_model::tu_t'(64'h1_E000_0000));
      servo.calibrate(longint'(cycle_ref), jd_servo_model::tu_t'(time_ref));
      reg_write(RegServoCtrl, 32'h1);
      servo.activate(longint'(env.apb.done_cycle));
      env.pps_ref.interval_bins = real'(ref_interval_ns) / 0.234375;
      env.pps_ref.first_edge = real'(8 * (env.cycle + 60000)) + 0.37;
      env.pps_ref.enabled = 1;
      $display("[%0d] full_scale: echo RMS %0.0f codes, trim gain 0x%04h, loop on", env.cycle, rms, gain);

      // Run through the loop's acquisition step and two more intervals
      servo_wait(60000 + 3 * longint'(real'(ref_interval_ns) / 1.875));
      servo_predict(longint'(env.cycle));
      servo_check(first_trace, locked_traces);
      for (int i = int'(first_trace); i < env.sink.traces.size(); i++) ovr_bins += env.sink.traces[i].ovr;
      $display("[%0d] full_scale: %0d traces, %0d overranged bins, %0d steps of the loop", env.cycle,
               env.sink.traces.size() - first_trace, ovr_bins, servo.steps.size());
      check(servo.steps.size() >= 1, "the loop made no time step while the echo was running");
      if ($test$plusargs("expect_ovr")) check(ovr_bins > 0, "no overranged bin at full scale");
      drain();

      // Compare the pulses ahead of the first reference edge with the model
      check_run(cfg, pulses, 0);
    endtask

    // Windows of 32 bins that start 5,250 cycles after their launch, with the time base 2 % fast, so every odd
    // launch finds the window of the launch before it pending and is refused. A new increment from pulse 3 on
    // makes the refused launch 3 load it ahead of the pending window of launch 2, which loads its own at its
    // c_0 and the refused launch's again after its last bin. Every trace and record is compared with the model.
    task test_win_pending_nco();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg retuned;
      jd_pulse_cfg cfg_of[];
      pulse_records_t recs[];
      int unsigned launches;
      int unsigned refused = 0, compared = 0, unsettled_pulses = 0, tail_pulses = 0, bad;
      longint t0_sec, t0_ns;
      cfg.period_ns = 10000;
      cfg.win_offset = 10500;
      cfg.win_length = 32;
      cfg.gauge = 8;
      retuned = cfg.copy();
      retuned.nco_inc = 32'h3100_0000;
      setup_scene(cfg, 1.0);
      reset_block(8);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      write_shadow(cfg);

      // Set the addend to 1.9125 ns before arming, each write after the resynchronization of the one before
      reg_poll(RegStatus, 32'h1 << 10, 0, 2000, "STATUS.STEP_BUSY before the addend");
      reg_write(RegAddendNs, 1);
      reg_poll(RegStatus, 32'h1 << 10, 0, 2000, "STATUS.STEP_BUSY before the addend fraction");
      reg_write(RegAddendFrac, 32'hE999_999A);
      enable_and_arm(20000, t0_sec, t0_ns);
      apply_after(1, retuned);
      wait_launch(8);
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      wait_window_end(retuned);
      drain();
      launches = env.launch_pin.rises.size() - arm_launch;
      cfg_of = new[launches];
      foreach (cfg_of[k]) cfg_of[k] = k < 3 ? cfg : retuned;

      // Note every launch before any pulse is modelled, then model and compare them in launch order
      for (int k = 0; k < int'(launches); k++)
        void'(env.model.accepts_launch(cfg_of[k], env.cycle_r, launch_pos_of(arm_launch + k)));
      collect_records(cfg, launches, recs);
      for (int k = 0; k < int'(launches); k++) begin
        jd_expected exp;
        jd_trace tr = trace_of(k);
        real xr[], xi[], yr[], yi[];
        bit stream_bad[];
        if (k == 0) env.model.rearm();
        model_launch(arm_launch + k, cfg_of[k], exp, xr, xi, yr, yi);
        if (exp == null) begin
          refused++;
          check(k % 2 == 1, $sformatf("launch %0d refused by the model, expected only odd launches", k));
          check(tr == null, $sformatf("launch %0d refused by the model has a trace", k));
          continue;
        end
        check(k % 2 == 0, $sformatf("launch %0d accepted by the model, expected only even launches", k));
        if (env.model.unsettled_bins > 0) unsettled_pulses++;
        if (env.front.tail_bins > 0) tail_pulses++;
        $display("[%0d] launch %0d: %0d head bins unsettled, last %0d bins reached by a later increment change",
                 env.cycle, k, env.model.unsettled_bins, env.front.tail_bins);
        if (tr == null) begin
          check(0, $sformatf("launch %0d accepted by the model has no trace", k));
          continue;
        end
        env.sb.compare(tr, exp, k, env.front.align);
        compared++;
        stream_bad = new[cfg.win_length];
        foreach (stream_bad[b]) stream_bad[b] = exp.after_refused;
        check_records(k, recs, xr, xi, yr, yi, exp, stream_bad, bad);
        $display("[%0d] launch %0d: %s", env.cycle, k, tr.describe());
      end
      check(unsettled_pulses > 0 && tail_pulses > 0,
            $sformatf("%0d pulses with unsettled bins and %0d with bins after a later change, expected both",
                      unsettled_pulses, tail_pulses));
      $display("win_pending_nco: %0d launches, %0d refused, %0d traces and their records compared", launches, refused,
               compared);
    endtask

    // Dispatch the sample-path tests
    task run_sample_test(string name);
      case (name)
        "win_overlap": test_win_overlap();
        "nco_retune": test_nco_retune();
        "carrier_shift": test_carrier_shift();
        "full_scale": test_full_scale();
        "win_pending_nco": test_win_pending_nco();
        default: check(0, {"unknown test ", name});
      endcase
    endtask
