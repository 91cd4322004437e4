// Sample-path tests

    localparam int unsigned IrqWinOverlapBit = 26;
    localparam int unsigned RetuneBins = 27;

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

      // Set the addend to 1.905669 or 1.9125 ns before arming, because it cannot change while armed
      reg_write(RegAddendNs, 1);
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

    // A new NCO increment applied to a pulse whose window starts close to its launch
    task test_nco_retune();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg retuned;
      jd_pulse_cfg cfg_of[$];
      pulse_records_t recs[];
      int unsigned pulses = 7;
      int unsigned changed = 3;
      int unsigned offset;
      int unsigned zero_bad = 0, compared = 0, faded_head = 0;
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
      for (int k = 0; k < int'(pulses); k++) begin
        jd_expected exp;
        real xr[], xi[], yr[], yi[];
        bit stream_bad[];
        stream_bad = new[0];
        check_pulse(k, trace_of(k), cfg_of[k], stream_bad, exp, xr, xi, yr, yi);
        model_faded += exp.win_faded;
        model_slack += exp.win_faded_slack;
        if (k == 0) continue;
        for (int b = 0; b < int'(cfg.win_length); b++) begin
          real err;
          shortint design_step;
          if (!recs[k].seen[b] || !recs[k-1].seen[b] || recs[k].rec[b].reinit) continue;
          if (k == int'(changed) + 1 && b < int'(RetuneBins) && recs[k].rec[b].faded) faded_head++;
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

      // The retuned pulse stores zero samples in its first bins and real ones after them
      for (int b = 0; b < int'(cfg.win_length); b++) begin
        record_t r = recs[changed].rec[b];
        bit zero = r.prev_x == '0 && r.prev_y == '0;
        if (!recs[changed].seen[b]) continue;
        if (zero != (b < int'(RetuneBins))) begin
          zero_bad++;
          if (zero_bad <= 3)
            check(0, $sformatf("retuned pulse %0d bin %0d: stored samples %s", changed, b,
                               zero ? "zero" : "kept"));
        end
      end
      check(faded_head == RetuneBins, $sformatf("pulse %0d: %0d of bins 0 to %0d faded", changed + 1, faded_head,
                                                RetuneBins - 1));
      check(compared >= 1000, $sformatf("only %0d steps compared", compared));

      // Fade counter, with the model's margin around the threshold
      reg_read(RegCntFade, fade_count);
      check(fade_count >= model_faded && fade_count <= model_faded + model_slack,
            $sformatf("CNT_FADE %0d, model %0d with %0d bins near the threshold", fade_count, model_faded,
                      model_slack));
      $display("nco_retune: window offset %0d, pulse %0d retuned, %0d head bins of pulse %0d faded, %0d steps compared, peak error %0.3f mrad",
               offset, changed, faded_head, changed + 1, compared, peak * 1000.0);
    endtask

    // Dispatch of the sample-path tests
    task run_sample_test(string name);
      case (name)
        "win_overlap": test_win_overlap();
        "nco_retune": test_nco_retune();
        default: check(0, {"unknown test ", name});
      endcase
    endtask
