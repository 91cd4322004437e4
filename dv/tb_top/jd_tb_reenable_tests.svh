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

    // Count the reads of the pulses launched since launch index first, and of the pulse after the last launch,
    // whose ring entry is written in the cycle after that launch and can be read for although it is never launched.
    // An AR whose burst does not follow the last one starts the reads of the next pulse that is not reinitialized,
    // but only once that pulse's predecessor has opened its window, because no read of a pulse can come before its
    // predecessor's bin 0 request. Any other AR is counted again for the pulse being read.
    function void check_reads(jd_pulse_cfg cfg, int unsigned first, int unsigned first_read, ref bit reinit[],
                              input int unsigned watched, longint disable_cycle, longint enable_cycle);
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

      // Give each AR to a pulse
      for (int i = int'(first_read); i < env.mem.ar_log.size(); i++) begin
        longint offset = longint'(env.mem.ar_log[i]) - longint'(cfg.state_base);
        int burst = int'(offset / 512);
        int next = current + 1;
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
        last_burst = burst;
        count[current][burst]++;

        // Allow a read whose ARVALID rose before the CTRL write took effect
        if (current == int'(watched)) begin
          if (longint'(env.mem.ar_cycles[i]) <= disable_cycle + 4) early++;
          else if (longint'(env.mem.ar_cycles[i]) <= enable_cycle) between++;
          else late++;
        end
      end

      // Expect every burst of a launched pulse read once, none of a reinitialized pulse and at most once of the
      // pulse after the last launch
      foreach (count[k]) begin
        if (k < int'(total) && !reinit[k]) pulses++;
        foreach (count[k][b]) begin
          int unsigned want = k == int'(total) ? count[k][b] : 1;
          if (k < int'(total) && reinit[k]) want = 0;
          if (k == int'(total)) pending += count[k][b];
          if (count[k][b] == want && want <= 1) continue;
          bad++;
          if (bad <= 10)
            check(0, $sformatf("pulse %0d since the first arming: burst %0d (0x%0h) read %0d times, expected %s", k,
                               b, cfg.state_base + 512 * b, count[k][b],
                               k == int'(total) ? "at most once" : $sformatf("%0d", want)));
        end
      end
      if (bad > 10) check(0, $sformatf("%0d bursts read other than once in all", bad));
      check(early > 0, $sformatf("no read of pulse %0d before ENABLE was cleared, so the drain met no prefetched burst",
                                  watched));
      check(between == 0, $sformatf("%0d reads of pulse %0d issued while ENABLE was 0", between, watched));
      $display("[%0d] reads: %0d pulses read, %0d reads, %0d of them for the entry after the last launch, pulse %0d read %0d bursts before ENABLE was cleared and %0d after it was set, %0d bursts read other than once",
               env.cycle, pulses, env.mem.ar_log.size() - first_read, pending, watched, early, late, bad);
    endfunction

    // Count the written bursts of each pulse of one arming, from write index first up to stop, by record tag
    function void check_writes(jd_pulse_cfg cfg, int unsigned first, int unsigned stop, int unsigned pulses,
                               string run);
      int unsigned bursts = cfg.win_length / 32;
      int unsigned count[][] = new[pulses];
      tag_t tag0 = '0;
      int unsigned bad = 0;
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
          bad++;
          if (bad <= 10)
            check(0, $sformatf("%s pulse %0d: burst %0d written %0d times, expected once", run, k, b, count[k][b]));
        end
      if (bad > 10) check(0, $sformatf("%s: %0d bursts written other than once in all", run, bad));
      $display("[%0d] writes of the %s: %0d bursts for %0d pulses, %0d written other than once", env.cycle, run,
               stop - first, pulses, bad);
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
      check_writes(cfg, first_write, second_write, watched + 1, "first run");
      check_writes(cfg, second_write, env.mem.wr_log.size(), fresh, "second run");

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

    task run_reenable_test(string name);
      case (name)
        "reenable": test_reenable();
        "reenable_chirp": test_reenable_chirp();
        default: check(0, {"unknown test ", name});
      endcase
    endtask
