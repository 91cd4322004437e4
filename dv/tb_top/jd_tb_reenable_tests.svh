// Re-enable tests

    // Write a register in a given access cycle, which must still be ahead
    task write_in_cycle(longint access, logic [11:0] addr, logic [31:0] data, string what);
      logic [31:0] unused;
      bit err;
      @(negedge bus.clk);
      check(longint'(env.cycle) + 2 <= access,
            $sformatf("%s: cycle %0d is too late for access cycle %0d", what, env.cycle, access));
      while (longint'(env.cycle) + 2 < access) @(negedge bus.clk);
      apb_transfer(1, addr, data, unused, err);
      check(!err, $sformatf("%s: PSLVERR", what));
      check(longint'(env.apb.done_cycle) - 1 == access,
            $sformatf("%s in access cycle %0d, expected %0d", what, longint'(env.apb.done_cycle) - 1, access));
    endtask

    // Cycle of the first AR that check_reads gave to each pulse, or -1, and the reads of each burst
    longint first_read_cycle[];
    int unsigned burst_reads[][];

    // Count the reads of the pulses launched since launch index first, and of the pulse after the last launch,
    // whose ring entry is written in the cycle after that launch and can be read for although it is never launched.
    // An AR whose burst does not follow the last one starts the reads of the next pulse that is not reinitialized,
    // but only once that pulse's predecessor has opened its window, because no read of a pulse can come before its
    // predecessor's bin 0 request. Any other AR is counted again for the pulse being read. The bursts of pulse
    // partial, which follows a refused launch and skips the bursts asked for before its reads start, are read at
    // most once. Pulses from second_from on are read from the state area of second when it is given. A disable
    // cycle below 0 means that ENABLE stayed set, so no read of pulse watched is expected around a drain.
    function void check_reads(jd_pulse_cfg cfg, int unsigned first, int unsigned first_read, ref bit reinit[],
                              input int unsigned watched, longint disable_cycle, longint enable_cycle,
                              int partial = -1, jd_pulse_cfg second = null, int unsigned second_from = 0);
      int unsigned total = env.launch_pin.rises.size() - first;
      int unsigned bursts = cfg.win_length / 32;
      longint open[] = new[total];
      int unsigned count[][] = new[total + 1];
      int current = -1;
      int last_burst = -1;
      int unsigned early = 0, between = 0, late = 0, pulses = 0, pending = 0, bad = 0;
      foreach (open[i])
        open[i] = jd_ref_model::window_start(cfg, env.cycle_r, env.launch_pin.rises[first + i] - longint'(ser_latency));
      foreach (count[k]) count[k] = new[bursts];
      first_read_cycle = new[total + 1];
      foreach (first_read_cycle[k]) first_read_cycle[k] = -1;

      // Give each AR to a pulse
      for (int i = int'(first_read); i < env.mem.ar_log.size(); i++) begin
        longint offset = longint'(env.mem.ar_log[i]) - longint'(cfg.state_base);
        int burst = int'(offset / 512);
        int next = current + 1;
        bit in_second = 0;
        if (second != null && (offset < 0 || burst >= int'(bursts))) begin
          offset = longint'(env.mem.ar_log[i]) - longint'(second.state_base);
          burst = int'(offset / 512);
          in_second = 1;
        end
        while (next < int'(total) && reinit[next]) next++;
        if (offset < 0 || burst >= int'(bursts)) begin
          check(0, $sformatf("read of 0x%0h outside the window", env.mem.ar_log[i]));
          continue;
        end
        if (current < 0 || burst <= last_burst) begin
          if (next <= int'(total) && next > 0 && longint'(env.mem.ar_cycles[i]) >= open[next-1]) current = next;
        end
        if (current < 0) begin
          check(0, $sformatf("read of burst %0d in cycle %0d before any pulse can be read", burst,
                             env.mem.ar_cycles[i]));
          continue;
        end
        if (second != null && in_second != (current >= int'(second_from))) begin
          check(0, $sformatf("read of 0x%0h in cycle %0d for pulse %0d is in the state area of the other arming",
                             env.mem.ar_log[i], env.mem.ar_cycles[i], current));
          continue;
        end
        last_burst = burst;
        count[current][burst]++;
        if (first_read_cycle[current] < 0) first_read_cycle[current] = longint'(env.mem.ar_cycles[i]);

        // Allow a read whose ARVALID rose before the CTRL write took effect
        if (current == int'(watched)) begin
          if (longint'(env.mem.ar_cycles[i]) <= disable_cycle + 4) early++;
          else if (longint'(env.mem.ar_cycles[i]) <= enable_cycle) between++;
          else late++;
        end
      end

      // Expect every burst of a launched pulse read once, none of a reinitialized pulse and at most once of the
      // pulse after the last launch and of the partial pulse
      foreach (count[k]) begin
        bit at_most_once = k == int'(total) || k == partial;
        if (k < int'(total) && !reinit[k]) pulses++;
        foreach (count[k][b]) begin
          int unsigned want = at_most_once ? count[k][b] : 1;
          if (k < int'(total) && reinit[k]) want = 0;
          if (k == int'(total)) pending += count[k][b];
          if (count[k][b] == want && want <= 1) continue;
          bad++;
          if (bad <= 10)
            check(0, $sformatf("pulse %0d since the first arming: burst %0d (0x%0h) read %0d times, expected %s", k,
                               b, (second != null && k >= int'(second_from) ? second.state_base : cfg.state_base) +
                               512 * b, count[k][b], at_most_once ? "at most once" : $sformatf("%0d", want)));
        end
      end
      if (bad > 10) check(0, $sformatf("%0d bursts read other than once in all", bad));
      burst_reads = count;
      if (disable_cycle < 0) begin
        $display("[%0d] reads: %0d pulses read, %0d reads, %0d of them for the entry after the last launch, %0d bursts read other than once",
                 env.cycle, pulses, env.mem.ar_log.size() - first_read, pending, bad);
        return;
      end
      check(early > 0, $sformatf("no read of pulse %0d before ENABLE was cleared, so the drain met no prefetched burst",
                                  watched));
      check(between == 0, $sformatf("%0d reads of pulse %0d issued while ENABLE was 0", between, watched));
      $display("[%0d] reads: %0d pulses read, %0d reads, %0d of them for the entry after the last launch, pulse %0d read %0d bursts before ENABLE was cleared and %0d after it was set, %0d bursts read other than once",
               env.cycle, pulses, env.mem.ar_log.size() - first_read, pending, watched, early, late, bad);
    endfunction

    // Count the bursts that were read at least once
    function int unsigned burst_count(int unsigned reads[]);
      int unsigned count = 0;
      foreach (reads[b]) if (reads[b] != 0) count++;
      return count;
    endfunction

    // Count the written bursts of each pulse of one arming, from write index first up to stop, by record tag, and
    // return how many of the first spared bursts of pulse spared_pulse were never written
    function int unsigned check_writes(jd_pulse_cfg cfg, int unsigned first, int unsigned stop, int unsigned pulses,
                                       string run, int spared_pulse = -1, int unsigned spared = 0);
      int unsigned bursts = cfg.win_length / 32;
      int unsigned count[][] = new[pulses];
      tag_t tag0 = '0;
      int unsigned bad = 0;
      int unsigned unwritten = 0;
      foreach (count[k]) count[k] = new[bursts];
      for (int i = int'(first); i < int'(stop); i++) begin
        longint offset = longint'(env.mem.wr_log[i].addr) - longint'(cfg.state_base);
        int burst = int'(offset / 512);
        record_t head = record_t'(env.mem.wr_log[i].data[0][127:0]);
        tag_t tag = head.tag;
        int unsigned k;
        if (i == int'(first)) tag0 = tag;
        k = int'(tag_t'(tag - tag0));
        if (offset < 0 || burst >= int'(bursts) || k >= pulses) begin
          check(0, $sformatf("%s: write of 0x%0h with tag %0d belongs to no pulse", run, env.mem.wr_log[i].addr, tag));
          continue;
        end
        count[k][burst]++;
      end
      foreach (count[k])
        foreach (count[k][b]) begin
          if (count[k][b] == 1) continue;

          // Allow the drained pulse's bursts whose first record can come before ENABLE is set again
          if (k == spared_pulse && b < int'(spared) && count[k][b] == 0) begin
            unwritten++;
            continue;
          end
          bad++;
          if (bad <= 10)
            check(0, $sformatf("%s pulse %0d: burst %0d written %0d times, expected once", run, k, b, count[k][b]));
        end
      if (bad > 10) check(0, $sformatf("%s: %0d bursts written other than once in all", run, bad));
      $display("[%0d] writes of the %s: %0d bursts for %0d pulses, %0d written other than once%s", env.cycle, run,
               stop - first, pulses, bad, spared_pulse < 0 ? "" :
               $sformatf(", %0d of pulse %0d's first %0d bursts never written", unwritten, spared_pulse, spared));
      return unwritten;
    endfunction

    // Launch pulse n, clear ENABLE and set it again with an ARM before pulse n's bins reach the streamer, then check
    // that pulse n is served from its own reads, each burst read and written once, and that the next run follows
    task reenable_run(jd_pulse_cfg cfg, longint disable_at, longint enable_at);
      int unsigned watched = 3;
      int unsigned fresh = 3;
      jd_pulse_cfg cfg_of[$];
      bit reinit[];
      int unsigned first_launch, first_trace, first_write, first_read, second_trace, second_write;
      longint first_t0, second_t0, launch, sec, ns;
      longint unsigned at;
      logic [31:0] status, value;
      jd_trace tr;
      first_launch = arm_launch;
      first_trace = arm_trace;
      first_write = arm_write;
      first_t0 = time_t0;
      first_read = env.mem.ar_log.size();

      // Drain and re-enable around launch n
      wait_launch(watched);
      launch = launch_cycle_of(env.launch_pin.rises[arm_launch + watched]);
      $display("[%0d] launch %0d in cycle %0d, its window opens in cycle %0d", env.cycle, watched, launch,
               jd_ref_model::window_start(cfg, env.cycle_r, env.launch_pin.rises[arm_launch + watched] -
                                          longint'(ser_latency)));
      write_in_cycle(launch + disable_at, RegCtrl, 32'h0, "ENABLE clear");
      $display("[%0d] ENABLE cleared in cycle %0d, launch + %0d", env.cycle, launch + disable_at, disable_at);

      // Choose T0 of the second run while the scheduler is disarmed
      read_time(sec, ns, at);
      ns += 20000;
      while (ns >= 1_000_000_000) begin
        ns -= 1_000_000_000;
        sec++;
      end
      reg_write(RegT0SecLo, 32'(sec));
      reg_write(RegT0SecHi, 32'(sec >> 32));
      reg_write(RegT0Ns, 32'(ns));
      second_t0 = (sec * 1_000_000_000 + ns) <<< 32;
      write_in_cycle(launch + enable_at, RegCtrl, 32'h1, "ENABLE set");
      write_in_cycle(launch + enable_at + 8, RegCmd, 32'h1 << CmdArm, "CMD.ARM");
      reg_read(RegApplyStatus, status);
      check(status[8] && !status[9], $sformatf("second ARM not accepted, APPLY_STATUS 0x%08h", status));
      $display("[%0d] ENABLE set in cycle %0d (launch + %0d) and armed in cycle %0d, t0 = %0d s %0d ns", env.cycle,
               launch + enable_at, enable_at, launch + enable_at + 8, sec, ns);
      arm_launch = env.launch_pin.rises.size();
      check(arm_launch == first_launch + watched + 1, $sformatf("%0d launches before the second run, expected %0d",
                                                                arm_launch - first_launch, watched + 1));

      // Take pulse n's trace, then run the second arming
      wait_traces(first_trace + watched + 1, 64'(cfg.period_ns) * 8 / 15 + 20000);
      second_trace = env.sink.traces.size();
      wait_launch(0);
      second_write = env.mem.wr_log.size();
      arm_trace = second_trace;
      arm_write = second_write;
      disarm_after(fresh - 1, cfg);
      wait_traces(arm_trace + fresh, 64'(fresh + 2) * (64'(cfg.period_ns) * 8 / 15) + 20000);
      wait_window_end(cfg);
      drain();
      check(env.launch_pin.rises.size() == arm_launch + fresh,
            $sformatf("%0d launches in the second run, expected %0d", env.launch_pin.rises.size() - arm_launch, fresh));
      check(env.mem.quiet(), "AXI transactions outstanding with IDLE set");
      check(!env.sink.in_frame() && env.sink.truncated == 0, "a trace was left open or cut");

      // Compare the first run, pulse n included, with the model
      cfg_of.push_back(cfg);
      arm_launch = first_launch;
      arm_trace = first_trace;
      arm_write = first_write;
      time_t0 = first_t0;
      $display("[%0d] first run: %0d pulses against the model", env.cycle, watched + 1);
      check_pulses(cfg_of, watched + 1, 0, 0);
      tr = trace_of(watched);
      if (tr != null)
        $display("[%0d] pulse %0d: streamer-invalidated %0d of %0d bins, reinitialized flag %0d", env.cycle, watched,
                 tr.stream_invalid, tr.count, tr.flags[3]);

      // Compare the second run, whose first pulse is reinitialized
      env.model.rearm();
      model_log.delete();
      launch_core.delete();
      arm_launch = first_launch + watched + 1;
      arm_trace = second_trace;
      arm_write = second_write;
      time_t0 = second_t0;
      $display("[%0d] second run: %0d pulses against the model", env.cycle, fresh);
      check_pulses(cfg_of, fresh, 0, 0);

      // Count reads and writes per pulse
      reinit = new[env.launch_pin.rises.size() - first_launch];
      foreach (reinit[k]) reinit[k] = k == 0 || k == int'(watched) + 1;
      check_reads(cfg, first_launch, first_read, reinit, watched, launch + disable_at, launch + enable_at);
      void'(check_writes(cfg, first_write, second_write, watched + 1, "first run"));
      void'(check_writes(cfg, second_write, env.mem.wr_log.size(), fresh, "second run"));

      // Expect no streamer event in either run
      foreach (CounterRegs[i]) begin
        reg_read(CounterRegs[i], value);
        check(value == 0, $sformatf("streamer counter 0x%03h reads %0d, expected 0", CounterRegs[i], value));
      end
      report_scoreboard("reenable");
    endtask

    // Gate mode with the window about 1,500 cycles after its launch
    task test_reenable();
      jd_pulse_cfg cfg = base_cfg();
      int unsigned length;
      longint disable_at, enable_at;
      if (!$value$plusargs("win_length=%d", length)) length = 256;
      if (!$value$plusargs("disable_at=%d", disable_at)) disable_at = 22;
      if (!$value$plusargs("enable_at=%d", enable_at)) enable_at = 124;
      cfg.period_ns = 12000;
      cfg.win_offset = 3000;
      cfg.win_length = length;
      cfg.state_base = 64'h00_0010_0000;
      env.mem.rd_lat_min = 40;
      env.mem.rd_lat_max = 120;
      $display("[%0d] reenable: %s, ENABLE cleared at launch + %0d and set at launch + %0d", env.cycle,
               cfg.describe(), disable_at, enable_at);
      start_run(cfg, 1.0);
      reenable_run(cfg, disable_at, enable_at);
    endtask

    // Chirp mode, where a pulse's bins reach the streamer about 3,400 cycles after its launch
    task test_reenable_chirp();
      jd_pulse_cfg cfg = chirp_cfg();
      int unsigned length;
      longint disable_at, enable_at;
      if (!$value$plusargs("win_length=%d", length)) length = 2048;
      if (!$value$plusargs("disable_at=%d", disable_at)) disable_at = 1000;
      if (!$value$plusargs("enable_at=%d", enable_at)) enable_at = 3000;
      cfg.win_length = length;
      cfg.state_base = 64'h00_0010_0000;
      env.mem.rd_lat_min = 40;
      env.mem.rd_lat_max = 120;
      $display("[%0d] reenable_chirp: %s, ENABLE cleared at launch + %0d and set at launch + %0d", env.cycle,
               cfg.describe(), disable_at, enable_at);
      start_chirp_run(cfg, 1.0);
      reenable_run(cfg, disable_at, enable_at);
    endtask

    // Launch pulse n, clear ENABLE and set it again with an ARM whose T0 is so close that the capture refuses the
    // new run's first launch, because pulse n's window counts as open then. Check that the pulse after the refused
    // one has no HIT bin, and that every later pulse is read from before its own launch and served in full, as
    // the pulses before the drain were. ENABLE is cleared at launch + stop_at and set at launch + restart_at, with
    // the ARM 8 cycles later. With disarm set, CMD.DISARM is written at launch + stop_at instead, ENABLE stays set
    // and the ARM comes at launch + restart_at. A new_base of 0 or more is written to STATE_BASE at
    // launch + base_at, so that the second run uses an area that no pulse has written.
    task reenable_refused_run(jd_pulse_cfg cfg, longint stop_at, longint restart_at, longint lead_ns,
                              bit disarm = 0, int unsigned watched = 3, longint new_base = -1, longint base_at = 0);
      int unsigned fresh = 6;
      jd_pulse_cfg next;
      jd_pulse_cfg cfg_of[$];
      bit reinit[];
      bit empty[];
      bit stream_bad[];
      pulse_records_t recs[];
      jd_expected exp;
      jd_trace tr;
      int unsigned first_launch, first_trace, first_write, first_read, second_trace, second_write, last;
      int unsigned bursts = cfg.win_length / 32;
      int unsigned spared, unwritten, refused = 0, clean = 0, bad;
      int unsigned hits = 0, valid = 0, chance = 0;
      int refused_index, prior_index;
      int unsigned overlap_before;
      longint first_t0, second_t0, launch, arm_cycle, t0_tu, t0_ns, sec, ns, c0, first_request;
      longint unsigned at;
      longint unsigned model_invalid = 0;
      logic [31:0] status, late, skipped, stale, rerr_bin, rerr, dropped, berr, overlap, irq;
      string first_figures = "", second_figures = "";
      first_launch = arm_launch;
      first_trace = arm_trace;
      first_write = arm_write;
      first_t0 = time_t0;
      first_read = env.mem.ar_log.size();
      next = cfg;
      if (new_base >= 0) begin
        next = cfg.copy();
        next.state_base = longint'(new_base);
      end

      // Stop the run around launch n
      wait_launch(watched);
      launch = launch_cycle_of(env.launch_pin.rises[arm_launch + watched]);
      c0 = jd_ref_model::window_start(cfg, env.cycle_r, env.launch_pin.rises[arm_launch + watched] -
                                      longint'(ser_latency));
      $display("[%0d] launch %0d in cycle %0d, its window opens in cycle %0d", env.cycle, watched, launch, c0);
      if (disarm) begin
        write_in_cycle(launch + stop_at, RegCmd, 32'h1 << CmdDisarm, "CMD.DISARM");
        $display("[%0d] disarmed in cycle %0d, launch + %0d", env.cycle, launch + stop_at, stop_at);
      end else begin
        write_in_cycle(launch + stop_at, RegCtrl, 32'h0, "ENABLE clear");
        $display("[%0d] ENABLE cleared in cycle %0d, launch + %0d", env.cycle, launch + stop_at, stop_at);
      end

      // Move the state area to memory that no write has reached
      if (next != cfg) begin
        env.mem.add_region(40'(next.state_base), 16 * longint'(next.win_length));
        write_in_cycle(launch + base_at, RegStateBaseLo, 32'(next.state_base & 64'hFFFF_F000), "STATE_BASE_LO");
        if ((next.state_base >> 32) != (cfg.state_base >> 32))
          reg_write(RegStateBaseHi, 32'((next.state_base >> 32) & 64'hFF));
        $display("[%0d] STATE_BASE 0x%010h written in cycle %0d, launch + %0d, after 0x%010h", env.cycle,
                 next.state_base, launch + base_at, base_at, cfg.state_base);
      end

      // Place T0 a fixed lead after the ARM's access cycle
      arm_cycle = launch + restart_at + (disarm ? 0 : 8);
      read_time(sec, ns, at);
      t0_tu = time_ref + (arm_cycle - longint'(cycle_ref)) * 8 * BinTu + (lead_ns <<< 32);
      t0_ns = (t0_tu + (64'sd1 <<< 32) - 1) >>> 32;
      sec = t0_ns / 1_000_000_000;
      ns = t0_ns % 1_000_000_000;
      reg_write(RegT0SecLo, 32'(sec));
      reg_write(RegT0SecHi, 32'(sec >> 32));
      reg_write(RegT0Ns, 32'(ns));
      second_t0 = t0_ns <<< 32;

      // Enable and arm
      if (!disarm) write_in_cycle(launch + restart_at, RegCtrl, 32'h1, "ENABLE set");
      write_in_cycle(arm_cycle, RegCmd, 32'h1 << CmdArm, "CMD.ARM");
      reg_read(RegApplyStatus, status);
      check(status[8] && !status[9], $sformatf("second ARM not accepted, APPLY_STATUS 0x%08h", status));
      if (disarm)
        $display("[%0d] armed in cycle %0d (launch + %0d), t0 = %0d s %0d ns, %0d ns after the ARM", env.cycle,
                 arm_cycle, arm_cycle - launch, sec, ns, lead_ns);
      else
        $display("[%0d] ENABLE set in cycle %0d (launch + %0d) and armed in cycle %0d, t0 = %0d s %0d ns, %0d ns after the ARM",
                 env.cycle, launch + restart_at, restart_at, arm_cycle, sec, ns, lead_ns);
      arm_launch = env.launch_pin.rises.size();
      check(arm_launch == first_launch + watched + 1, $sformatf("%0d launches before the second run, expected %0d",
                                                                arm_launch - first_launch, watched + 1));

      // Take pulse n's trace, then let the second run's writes start after pulse n's
      wait_traces(first_trace + watched + 1, 64'(cfg.period_ns) * 8 / 15 + 20000);
      second_trace = env.sink.traces.size();
      wait_launch(1);
      second_write = env.mem.wr_log.size();
      arm_trace = second_trace;
      arm_write = second_write;

      // Run the second arming, whose first launch gives no trace
      disarm_after(fresh - 1, cfg);
      wait_traces(arm_trace + fresh - 1, 64'(fresh + 2) * (64'(cfg.period_ns) * 8 / 15) + 20000);
      wait_window_end(cfg);
      drain();
      last = env.launch_pin.rises.size();
      check(last == arm_launch + fresh, $sformatf("%0d launches in the second run, expected %0d", last - arm_launch,
                                                  fresh));
      check(env.mem.quiet(), "AXI transactions outstanding with IDLE set");
      check(!env.sink.in_frame() && env.sink.truncated == 0, "a trace was left open or cut");
      if (last != arm_launch + fresh) return;

      // Note every launch in launch order before any pulse is modelled
      overlap_before = env.model.win_overlap_events;
      for (int unsigned index = first_launch; index < last; index++)
        void'(env.model.accepts_launch(index < arm_launch ? cfg : next, env.cycle_r, launch_pos_of(index)));

      // Show which rule refuses the second run's first launch
      prior_index = env.front.note_launch(cfg, launch_pos_of(arm_launch - 1));
      refused_index = env.front.note_launch(next, launch_pos_of(arm_launch));
      begin
        jd_front_model::launch_t drained = env.front.launches[prior_index];
        jd_front_model::launch_t rearmed = env.front.launches[refused_index];
        $display("[%0d] second run's first launch in cycle %0d, window slot %0d cycles after pulse %0d's, whose capture window ends %0d cycles and open span %0d cycles after its start, accepted by the model %0d",
                 env.cycle, rearmed.cycle, rearmed.c0 - drained.c0, watched, drained.window_end - drained.c0,
                 drained.open_end - drained.c0, rearmed.accepted);
        check(!rearmed.accepted, "the model accepts the second run's first launch, so the run shows no refusal");
        check(drained.accepted && rearmed.cycle >= drained.c0,
              "the second run's first launch comes before pulse n's window opened");
        if (cfg.chirp)
          check(rearmed.c0 >= drained.window_end && rearmed.c0 < drained.open_end,
                "the second run's first window does not start in the look-ahead and hop margin of pulse n");
        else
          check(rearmed.c0 < drained.window_end, "the second run's first window does not start in pulse n's window");
      end

      // Compare the first run, pulse n included, whose drained bursts may be missing
      cfg_of.push_back(cfg);
      arm_launch = first_launch;
      arm_trace = first_trace;
      arm_write = first_write;
      time_t0 = first_t0;
      records_may_drop = 1;
      missing_records = 0;
      $display("[%0d] first run: %0d pulses against the model", env.cycle, watched + 1);
      check_pulses(cfg_of, watched + 1, 0, 0);
      records_may_drop = 0;
      foreach (model_log[i]) model_invalid += model_log[i].win_stream_invalid;
      for (int k = 0; k <= int'(watched); k++) begin
        tr = trace_of(k);
        first_figures = {first_figures, tr == null ? " none" : $sformatf(" %0d", tr.stream_invalid)};
      end

      // Model the second run, whose first launch the capture refuses
      env.model.rearm();
      arm_launch = first_launch + watched + 1;
      arm_trace = second_trace;
      arm_write = second_write;
      time_t0 = second_t0;
      period_of = cfg_of;
      collect_records(next, fresh - 1, recs);
      $display("[%0d] second run: %0d launches against the model", env.cycle, fresh);
      for (int k = 0; k < int'(fresh); k++) begin
        longint launch_pos = launch_pos_of(arm_launch + k);
        int unsigned flagged = 0;
        tr = trace_of(k);
        if (!env.model.accepts_launch(next, env.cycle_r, launch_pos)) begin
          env.model.refuse_launch(next, env.cycle_r, launch_pos);
          refused++;
          check(k == 0, $sformatf("second run launch %0d refused by the model", k));
          check(tr == null, $sformatf("refused launch %0d has a trace", k));
          second_figures = {second_figures, " refused"};
          $display("[%0d] launch %0d: refused by the model, trace present %0d", env.cycle, k, tr != null);
          continue;
        end
        exp = env.model_launch(next, launch_pos, empty);
        model_invalid += exp.win_stream_invalid;
        if (tr == null) begin
          check(0, $sformatf("second run launch %0d accepted by the model has no trace", k));
          second_figures = {second_figures, " none"};
          continue;
        end
        env.sb.compare(tr, exp, k, env.front.align);
        check_launch(k, tr, next);

        // Check the records, which follow the refused launch's missing ones
        stream_bad = new[cfg.win_length];
        foreach (stream_bad[b]) stream_bad[b] = exp.after_refused;
        if (k > 0) begin
          check_records(k - 1, recs, env.bin_xr, env.bin_xi, env.bin_yr, env.bin_yi, exp, stream_bad, bad);
          for (int b = 0; b < int'(cfg.win_length); b++) if (recs[k-1].seen[b] && recs[k-1].rec[b].reinit) flagged++;
        end
        if (k == 1) begin
          check(exp.after_refused && tr.stream_invalid == cfg.win_length && tr.flags[3] == 1'b0,
                $sformatf("pulse after the refused launch: %0d of %0d bins streamer-invalidated, reinit flag %0d",
                          tr.stream_invalid, cfg.win_length, tr.flags[3]));

          // Count the bins taken as HIT, whose written records are not flagged reinitialized
          foreach (tr.samples[i]) if (tr.samples[i] != -32768) valid++;
          for (int b = 0; b < int'(cfg.win_length); b++) if (recs[0].seen[b] && !recs[0].rec[b].reinit) hits++;
          check(hits == 0 && valid == 0, $sformatf("pulse after the refused launch: %0d bins HIT, %0d valid samples",
                                                   hits, valid));
        end
        if (k >= 2) begin
          check(tr.stream_invalid == 0, $sformatf("pulse %0d, %0d after the refused launch: %0d of %0d bins streamer-invalidated",
                                                  k, k, tr.stream_invalid, cfg.win_length));
          if (tr.stream_invalid == 0) clean++;
        end
        second_figures = {second_figures, $sformatf(" %0d", tr.stream_invalid)};
        $display("[%0d] pulse %0d: %0d of %0d bins streamer-invalidated, model %0d, %0d records flagged reinitialized: %s",
                 env.cycle, k, tr.stream_invalid, cfg.win_length, exp.win_stream_invalid, flagged, tr.describe());
      end
      check(refused == 1, $sformatf("%0d launches of the second run refused by the model, expected 1", refused));
      check(clean >= fresh - 2, $sformatf("%0d pulses from the second after the refused one on without an invalid bin, expected %0d",
                                          clean, fresh - 2));

      // Count reads per pulse, and expect each pulse but the one after the refusal read from before its launch
      reinit = new[last - first_launch];
      foreach (reinit[k]) reinit[k] = k == 0 || k == int'(watched) + 1;
      check_reads(cfg, first_launch, first_read, reinit, watched, disarm ? -1 : launch + stop_at,
                  launch + restart_at, int'(watched) + 2, next != cfg ? next : null, watched + 1);
      for (int k = 1; k < int'(last - first_launch); k++) begin
        longint launched = launch_cycle_of(env.launch_pin.rises[first_launch + k]);
        if (reinit[k] || k == int'(watched) + 2) continue;
        $display("[%0d] pulse %0d since the first arming: launch in cycle %0d, first read in cycle %0d", env.cycle, k,
                 launched, first_read_cycle[k]);
        check(first_read_cycle[k] >= 0 && first_read_cycle[k] < launched,
              $sformatf("pulse %0d since the first arming read only after its launch", k));
      end

      // Count the records of the new area that a decision on the tag alone would take as HIT in the pulse after
      // the refused launch, in the bursts read for it. Without one the run cannot tell the two decisions apart.
      if (next != cfg && recs.size() > 0 && recs[0].seen.size() > 0) begin
        tag_t expected_tag = tag_t'(recs[0].rec[0].tag - 1);
        for (int b = 0; b < int'(cfg.win_length); b++) begin
          logic [AxiAddrWidth-1:0] addr = 40'(next.state_base + 16 * longint'(b));
          jd_axi_mem::beat_t beat = env.mem.fill(longint'(addr >> 5));
          record_t unwritten_record = addr[4] ? record_t'(beat[255:128]) : record_t'(beat[127:0]);
          if (burst_reads[watched + 2][b / 32] != 0 && unwritten_record.tag == expected_tag) chance++;
        end
        check(recs[0].seen[0] && chance > 0,
              $sformatf("%0d unwritten records read for the pulse after the refused launch carry its expected tag %0d",
                        chance, expected_tag));
        $display("[%0d] pulse after the refused launch: %0d of its bursts read, %0d of their unwritten records carry the expected tag %0d, %0d bins HIT, %0d valid samples",
                 env.cycle, burst_count(burst_reads[watched + 2]), chance, expected_tag, hits, valid);
      end

      // Count writes per pulse, where the drain may drop the bursts of pulse n asked for before ENABLE is set
      first_request = c0 + 91 + (cfg.chirp ? longint'(CompLatency) : 0);
      spared = first_request > arm_cycle ? 0 : int'((arm_cycle - first_request) / 64) + 1;
      if (disarm) spared = 0;
      if (spared > bursts) spared = bursts;
      unwritten = check_writes(cfg, first_write, second_write, watched + 1, "first run", watched, spared);
      void'(check_writes(next, second_write, env.mem.wr_log.size(), fresh - 1, "second run"));
      check(missing_records == 32 * unwritten, $sformatf("%0d records missing in the first run, expected %0d",
                                                         missing_records, 32 * unwritten));

      // Counters against the model
      reg_read(RegCntLate, late);
      reg_read(RegCntSkipped, skipped);
      reg_read(RegCntStale, stale);
      reg_read(RegCntRerrBin, rerr_bin);
      reg_read(RegCntRerr, rerr);
      reg_read(RegCntDropped, dropped);
      reg_read(RegCntBerr, berr);
      reg_read(RegCntWinOverlap, overlap);
      reg_read(RegIrqStatus, irq);
      $display("[%0d] counters: late %0d, skipped %0d, stale %0d, R error bins %0d, R errors %0d, dropped %0d, B errors %0d, window overlaps %0d, IRQ_STATUS 0x%08h",
               env.cycle, late, skipped, stale, rerr_bin, rerr, dropped, berr, overlap, irq);
      check(longint'(late) + longint'(skipped) + longint'(stale) + longint'(rerr_bin) == longint'(model_invalid),
            $sformatf("%0d streamer-invalidated bins counted, model %0d",
                      longint'(late) + longint'(skipped) + longint'(stale) + longint'(rerr_bin), model_invalid));
      check(rerr == 0 && berr == 0, $sformatf("CNT_RERR %0d, CNT_BERR %0d, expected 0", rerr, berr));
      check(dropped == unwritten, $sformatf("CNT_DROPPED %0d, expected the %0d bursts of pulse %0d never written",
                                            dropped, unwritten, watched));
      check(overlap == env.model.win_overlap_events - overlap_before && overlap == 1,
            $sformatf("CNT_WIN_OVERLAP %0d, model %0d, expected 1", overlap, env.model.win_overlap_events - overlap_before));
      check(irq[IrqWinOverlap], $sformatf("IRQ_STATUS 0x%08h without WIN_OVERLAP", irq));
      $display("[%0d] streamer-invalidated bins per pulse: first run%s, second run%s", env.cycle, first_figures,
               second_figures);
      report_scoreboard("reenable_refused");
    endtask

    // Gate mode with the window 4 cycles after its launch, so that the re-armed run's first launch falls in the
    // drained pulse's window
    task test_reenable_refused();
      jd_pulse_cfg cfg = base_cfg();
      longint disable_at, enable_at, lead_ns;
      if (!$value$plusargs("disable_at=%d", disable_at)) disable_at = 22;
      if (!$value$plusargs("enable_at=%d", enable_at)) enable_at = 124;
      if (!$value$plusargs("t0_lead=%d", lead_ns)) lead_ns = 4485;
      cfg.period_ns = 12000;
      cfg.win_offset = 8;
      cfg.win_length = 2048;
      cfg.state_base = 64'h00_0010_0000;
      env.mem.rd_lat_min = 107;
      env.mem.rd_lat_max = 800;
      $display("[%0d] reenable_refused: %s, ENABLE cleared at launch + %0d and set at launch + %0d, T0 %0d ns after the ARM",
               env.cycle, cfg.describe(), disable_at, enable_at, lead_ns);
      start_run(cfg, 1.0);
      reenable_refused_run(cfg, disable_at, enable_at, lead_ns);
    endtask

    // Chirp mode, with T0 placing the re-armed run's first window after the drained pulse's look-ahead bins but
    // inside its hop margin. Keep the 16 us period, because at 12 us the ENABLE clear would drop the last bursts
    // of the pulse before the drained one, which are still being requested then.
    task test_reenable_refused_chirp();
      jd_pulse_cfg cfg = chirp_cfg();
      longint disable_at, enable_at, lead_ns;
      if (!$value$plusargs("disable_at=%d", disable_at)) disable_at = 1000;
      if (!$value$plusargs("enable_at=%d", enable_at)) enable_at = 2000;
      if (!$value$plusargs("t0_lead=%d", lead_ns)) lead_ns = 5100;
      cfg.win_length = 2048;
      cfg.state_base = 64'h00_0010_0000;
      env.mem.rd_lat_min = 107;
      env.mem.rd_lat_max = 800;
      $display("[%0d] reenable_refused_chirp: %s, ENABLE cleared at launch + %0d and set at launch + %0d, T0 %0d ns after the ARM",
               env.cycle, cfg.describe(), disable_at, enable_at, lead_ns);
      start_chirp_run(cfg, 1.0);
      reenable_refused_run(cfg, disable_at, enable_at, lead_ns);
    endtask

    // CMD.DISARM right after launch 2, STATE_BASE moved to an area that no pulse has written, and an ARM whose first
    // launch the capture refuses as above, in gate mode at 12 us or in chirp mode at 16 us. The pulse after the
    // refused launch reads the new area, where about one record in sixteen carries its expected tag by chance.
    task test_refused_unwritten(bit chirp);
      jd_pulse_cfg cfg = chirp ? chirp_cfg() : base_cfg();
      longint disarm_at, base_at, arm_at, lead_ns, new_base;
      if (!$value$plusargs("disarm_at=%d", disarm_at)) disarm_at = 22;
      if (!$value$plusargs("base_at=%d", base_at)) base_at = 34;
      if (!$value$plusargs("arm_at=%d", arm_at)) arm_at = 76;
      if (!$value$plusargs("t0_lead=%d", lead_ns)) lead_ns = chirp ? 8722 : 4485;
      if (!$value$plusargs("new_base=%h", new_base)) new_base = 64'h00_0083_E000;
      if (!chirp) begin
        cfg.period_ns = 12000;
        cfg.win_offset = 8;
      end
      cfg.win_length = 2048;
      cfg.state_base = 64'h00_0010_0000;
      env.mem.rd_lat_min = 107;
      env.mem.rd_lat_max = 800;
      $display("[%0d] refused_unwritten%s: %s, CMD.DISARM at launch + %0d, STATE_BASE 0x%010h at launch + %0d, ARM at launch + %0d with T0 %0d ns ahead",
               env.cycle, chirp ? "_chirp" : "", cfg.describe(), disarm_at, new_base, base_at, arm_at, lead_ns);
      if (chirp) start_chirp_run(cfg, 1.0);
      else start_run(cfg, 1.0);
      reenable_refused_run(cfg, disarm_at, arm_at, lead_ns, 1, 2, new_base, base_at);
    endtask

    task run_reenable_test(string name);
      case (name)
        "reenable": test_reenable();
        "reenable_chirp": test_reenable_chirp();
        "reenable_refused": test_reenable_refused();
        "reenable_refused_chirp": test_reenable_refused_chirp();
        "refused_unwritten": test_refused_unwritten(0);
        "refused_unwritten_chirp": test_refused_unwritten(1);
        default: check(0, {"unknown test ", name});
      endcase
    endtask
