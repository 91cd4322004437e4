// Gauge testbench tasks

    function void check(bit condition, string what);
      if (!condition) begin
        failures++;
        if (failures <= 60) $display("[%0d] CHECK FAILED: %s", env.cycle, what);
      end
    endfunction

    task wait_cycles(longint unsigned count);
      repeat (count) @(posedge bus.clk);
    endtask

    // Hold the block and its partners in reset, return in cycle R - 1
    task reset_block(int unsigned cycles);
      bus.rst_n <= 1'b0;
      @(posedge bus.clk);
      env.reset(0);
      repeat (cycles) @(posedge bus.clk);
      bus.rst_n <= 1'b1;
      @(posedge bus.clk);
    endtask

    task apb_access(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                    output bit err);
      int unsigned ticket;

      // Queue at the falling edge so the driver starts at the next rising edge
      @(negedge bus.clk);
      ticket = env.apb.push(write, addr, data, 4'hF);
      while (env.apb.completed < ticket) @(posedge bus.clk);
      rdata = env.apb.last_rdata;
      err = env.apb.last_err;
    endtask

    task reg_write(logic [11:0] addr, logic [31:0] data);
      logic [31:0] unused;
      bit err;
      apb_access(1, addr, data, unused, err);
      check(!err, $sformatf("APB write 0x%03h answered with PSLVERR", addr));
    endtask

    task reg_read(logic [11:0] addr, output logic [31:0] data);
      bit err;
      apb_access(0, addr, 32'h0, data, err);
      check(!err, $sformatf("APB read 0x%03h answered with PSLVERR", addr));
    endtask

    // Poll a register field until it matches or the budget runs out
    task reg_poll(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, longint unsigned budget,
                  string what);
      logic [31:0] data;
      longint unsigned start = env.cycle;
      do begin
        reg_read(addr, data);
        if ((data & mask) == value) return;
        wait_cycles(16);
      end while (env.cycle - start < budget);
      check(0, $sformatf("timed out waiting for %s", what));
    endtask

    // Report the partners' own checks and the verdict
    task finish_test();
      wait_cycles(4);
      if (env.mem.errors != 0) begin
        failures += env.mem.errors;
        $display("AXI memory checker: %0d errors", env.mem.errors);
        foreach (env.mem.messages[i]) $display("  %s", env.mem.messages[i]);
      end
      if (env.sink.errors != 0) begin
        failures += env.sink.errors;
        $display("stream parser: %0d errors", env.sink.errors);
      end
      $display("cycles %0d, AXI reads %0d writes %0d, traces %0d", env.cycle, env.mem.rd_bursts, env.mem.wr_bursts,
               env.sink.traces.size());
      if (failures == 0) $display("TEST PASSED: %s", test_name);
      else $display("TEST FAILED: %s with %0d failed checks", test_name, failures);
      $finish;
    endtask

    // Write one coefficient set through the staging port
    task load_coefficients(int unsigned set, int unsigned gate_bins, real scale);
      env.front.make_coefficients(set, gate_bins, scale);
      reg_write(RegCoefAddr, set << 9);
      for (int a = 0; a < 16; a++)
        for (int t = 0; t < 32; t++) reg_write(RegCoefData, 32'(env.front.coef[set][a][t] & 16'hFFFF));
    endtask

    task write_shadow(jd_pulse_cfg cfg);
      reg_write(RegPeriodNs, cfg.period_ns);
      reg_write(RegPeriodFrac, cfg.period_frac);
      reg_write(RegRoundTripNs, cfg.round_trip_ns);
      reg_write(RegWinOffset, cfg.win_offset);
      reg_write(RegWinLength, cfg.win_length);
      reg_write(RegStateBaseLo, 32'(cfg.state_base & 64'hFFFF_F000));
      reg_write(RegStateBaseHi, 32'((cfg.state_base >> 32) & 64'hFF));
      reg_write(RegNcoInc, cfg.nco_inc);
      reg_write(RegDcCfg, {24'h0, 4'(cfg.mf_shift), 3'h0, cfg.mf_set});
      reg_write(RegFadeThresh, 32'(cfg.fade_thresh));
      reg_write(RegGauge, cfg.gauge);
      reg_write(RegFilter, {11'h0, 5'(cfg.out_shift), 1'b0, 3'(cfg.avg_log2), 2'h0, 2'(cfg.out_mode), 3'h0,
                            5'(cfg.hp_k)});
      reg_write(RegTraceStart, 0);
      reg_write(RegTraceCount, cfg.win_length);
      reg_write(RegTraceStride, 1);
      reg_write(RegGateBins, cfg.gate_bins);
    endtask

    // Enable, then arm with t0 a given time after the time base reading
    task enable_and_arm(longint unsigned lead_ns);
      logic [31:0] lo, hi, ns, status;
      longint sec, t0_ns;
      reg_write(RegSerLatency, ser_latency);
      reg_write(RegDesLatency, des_latency);
      reg_write(RegCtrl, 32'h1);
      reg_read(RegTimeSecLo, lo);
      reg_read(RegTimeSecHi, hi);
      reg_read(RegTimeNs, ns);
      sec = {hi[15:0], lo};
      t0_ns = longint'(ns[29:0]) + longint'(lead_ns);
      while (t0_ns >= 1_000_000_000) begin
        t0_ns -= 1_000_000_000;
        sec++;
      end
      reg_write(RegT0SecLo, 32'(sec));
      reg_write(RegT0SecHi, 32'(sec >> 32));
      reg_write(RegT0Ns, 32'(t0_ns));
      arm_launch = env.launch_pin.rises.size();
      reg_write(RegCmd, 32'h1 << CmdArm);
      reg_read(RegApplyStatus, status);
      check(status[8] && !status[9], $sformatf("ARM not accepted, APPLY_STATUS 0x%08h", status));
    endtask

    // Configuration plan of the current arming
    typedef struct {
      int unsigned first_pulse;
      jd_pulse_cfg cfg;
    } plan_entry_t;

    plan_entry_t plan[$];
    int unsigned trace_base;
    jd_pulse_cfg run_cfg;

    // Totals of one arming
    typedef struct {
      int unsigned pulses;
      int unsigned traces;
      int unsigned skipped_traces;
      longint unsigned faded;
      longint unsigned stream_invalid;
      longint unsigned other_invalid;
      longint unsigned host_lost;
      longint unsigned samples_checked;
      longint unsigned valid_samples;
      int unsigned demod_errors;
    } run_totals_t;

    run_totals_t totals;

    // Expected results and received samples per pulse, for comparisons across runs
    jd_gauge_pulse results[];
    int trace_of[];
    int hp_written[][];

    // Demodulator inputs of every pulse of the last checked arming
    jd_gauge_in_t inputs[][];

    // Write log entries of each burst, in pulse order
    int wr_index[][$];

    localparam int NoPoke = -2147483648;

    // Take the records of a burst as the memory hands them out
    function void snapshot_read(logic [AxiAddrWidth-1:0] addr, longint unsigned cycle);
      read_snap_t snap;
      snap.cycle = cycle;
      for (int r = 0; r < 32; r++) snap.rec[r] = env.mem.peek_record(addr + 40'(16 * r));
      reads[longint'(addr)].push_back(snap);
      reads_total++;
    endfunction

    // Rewrite the high-pass state of freshly committed records
    function void prepare_writes();
      while (writes_seen < env.mem.wr_log.size()) begin
        longint unsigned addr = longint'(env.mem.wr_log[writes_seen].addr);
        longint offset = longint'(addr) - longint'(poke_base);
        int burst;
        writes_seen++;
        if (poke_mode == POKE_NONE || env.mem.wr_log[writes_seen-1].resp != 2'b00) continue;
        if (offset < 0 || offset / 512 >= poke_value.size() / 32) continue;
        if (poke_mode == POKE_IMPULSE && poke_done.exists(addr)) continue;
        poke_done[addr] = 1;
        burst = int'(offset / 512);
        for (int beat = 0; beat < 16; beat++) begin
          logic [AxiDataWidth-1:0] data = env.mem.wr_log[writes_seen-1].data[beat];
          for (int half = 0; half < 2; half++) begin
            int b = burst * 32 + beat * 2 + half;
            record_t r = record_t'(data[128*half+:128]);
            if (poke_value[b] == NoPoke) continue;
            r.hp = HpWidth'(poke_value[b]);
            data[128*half+:128] = r;
          end
          env.mem.poke(40'(addr + 32 * beat), data);
        end
      end
    endfunction

    // Configuration of pulse n of the current arming
    function jd_pulse_cfg cfg_of(int unsigned n);
      jd_pulse_cfg cfg = plan[0].cfg;
      foreach (plan[i]) if (plan[i].first_pulse <= n) cfg = plan[i].cfg;
      return cfg;
    endfunction

    function int unsigned launches_since_arm();
      return env.launch_pin.rises.size() - arm_launch;
    endfunction

    // Reset with the partners, load the block and arm it with cfg
    task start_run(jd_pulse_cfg cfg, string label);
      plan_entry_t entry;

      // Release reset on a fixed phase of the 8-cycle carrier period. Test the cycle count at the falling edge,
      // because at the rising edge the environment may not have counted that edge yet.
      do @(negedge bus.clk); while (env.cycle % 8 != 0);
      reset_block(8);
      env.mem.wr_log.delete();
      writes_seen = 0;
      reads.delete();
      poke_done.delete();
      full_scale.delete();
      plan.delete();
      trace_base = env.sink.traces.size();
      totals = '{default: 0};
      run_cfg = cfg;
      poke_base = cfg.state_base;
      $display("[%0d] %s: reset released", env.cycle, label);

      // Load coefficients, timing and the first set
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_shadow(cfg);
      env.mem.add_region(40'(cfg.state_base), 16 * longint'(cfg.win_length));
      enable_and_arm(20000);
      entry.first_pulse = 0;
      entry.cfg = cfg;
      plan.push_back(entry);
      $display("[%0d] %s: armed with %s", env.cycle, label, cfg.describe());
    endtask

    // Apply a new set and note the first pulse that uses it
    task apply_cfg(jd_pulse_cfg cfg);
      logic [31:0] index, status;
      plan_entry_t entry;
      write_shadow(cfg);
      reg_write(RegCmd, 32'h1 << CmdApply);
      reg_poll(RegStatus, 32'h1 << StatusApplyPending, 32'h0, 40000, "APPLY capture");
      reg_read(RegPulseIndexLo, index);
      reg_read(RegApplyStatus, status);
      check(status[0] && !status[1], $sformatf("APPLY not accepted, APPLY_STATUS 0x%08h", status));
      entry.first_pulse = index + 1;
      entry.cfg = cfg;
      plan.push_back(entry);
      $display("[%0d] set for pulse %0d: %s", env.cycle, index + 1, cfg.describe());
    endtask

    task wait_pulses(int unsigned count, longint unsigned budget);
      longint unsigned start = env.cycle;
      while (launches_since_arm() < count && env.cycle - start < budget) wait_cycles(32);
      check(launches_since_arm() >= count, $sformatf("%0d launches after %0d cycles, expected %0d",
                                                     launches_since_arm(), budget, count));
    endtask

    // Drain between pulses, then let the stream empty
    task end_run();
      int unsigned quiet = 0;
      int unsigned bursts = run_cfg.win_length / 32;
      int unsigned launched;
      longint unsigned start = env.cycle;

      // Clear ENABLE only once the last launched pulse has written back every burst, since a drain drops later bursts
      do begin
        launched = launches_since_arm();
        while (env.mem.wr_log.size() < launched * bursts && env.cycle - start < 100_000) wait_cycles(8);
        wait_cycles(8);
      end while (launches_since_arm() != launched && env.cycle - start < 100_000);
      check(env.mem.wr_log.size() >= launched * bursts, "write-back of the last pulse did not complete");
      reg_write(RegCtrl, 32'h0);
      reg_poll(RegStatus, 32'h1, 32'h1, 400_000, "STATUS.IDLE after the drain");
      while (quiet < 600) begin
        @(posedge bus.clk);
        quiet = (bus.axis_valid || env.sink.in_frame()) ? 0 : quiet + 1;
      end
      totals.pulses = launches_since_arm();
      $display("[%0d] drained after %0d launches, %0d traces received", env.cycle, totals.pulses,
               env.sink.traces.size() - trace_base);
    endtask

    // Port cycle of the first slot of pulse n's window
    function longint window_start(int unsigned n, jd_pulse_cfg cfg);
      longint launch_pos = env.launch_pin.rises[arm_launch + n] - longint'(env.ser_latency);
      longint p = launch_pos + 4 * longint'(cfg.win_offset);
      longint c0 = p >>> 3;
      if (((c0 - env.cycle_r) % 2) != 0) c0--;
      return c0;
    endfunction

    // Assemble the demodulator output of pulse n from the records read and written
    function void gather(int unsigned n, jd_pulse_cfg cfg, bit reinit, output jd_gauge_in_t in[],
                         output record_t written[]);
      int unsigned length = cfg.win_length;
      tag_t tag0 = 0;
      bit have_tag = 0;
      in = new[length];
      written = new[length];
      for (int k = 0; k < int'(length / 32); k++) begin
        longint unsigned addr = cfg.state_base + 512 * longint'(k);
        int entry = (n < wr_index[k].size()) ? wr_index[k][n] : -1;
        longint unsigned commit;
        read_snap_t snap;
        bit have_snap = 0;
        if (entry < 0) begin
          check(0, $sformatf("pulse %0d burst %0d: no write", n, k));
          continue;
        end
        commit = env.mem.wr_log[entry].cycle;
        if (reads.exists(addr)) begin
          int lo = 0, hi = reads[addr].size();

          // Find the last read before the commit
          while (lo < hi) begin
            int mid = (lo + hi) / 2;
            if (reads[addr][mid].cycle < commit) lo = mid + 1;
            else hi = mid;
          end
          if (lo > 0) begin
            snap = reads[addr][lo-1];
            have_snap = 1;
          end
        end
        for (int r = 0; r < 32; r++) begin
          int b = 32 * k + r;
          record_t nr = record_t'(env.mem.wr_log[entry].data[r/2][128*(r%2)+:128]);
          written[b] = nr;
          if (!have_tag) begin
            tag0 = nr.tag;
            have_tag = 1;
          end
          if (nr.tag != tag0) demod_error($sformatf("pulse %0d bin %0d: tag %0d, bin 0 has %0d", n, b, nr.tag, tag0));
          in[b].hit = !reinit && !nr.reinit;
          if (!in[b].hit) begin
            if (!nr.reinit || nr.phase != 0 || nr.faded)
              demod_error($sformatf("pulse %0d bin %0d: reinitialized record with reinit %0d phase %0d faded %0d", n, b,
                                    nr.reinit, nr.phase, nr.faded));
            continue;
          end
          if (!have_snap) begin
            demod_error($sformatf("pulse %0d bin %0d: HIT without a read of its burst", n, b));
            in[b].hit = 0;
            continue;
          end
          check_demod(n, b, cfg, snap.rec[r], nr, in[b]);
        end
      end
    endfunction

    function void demod_error(string msg);
      totals.demod_errors++;
      check(0, {"demodulator input: ", msg});
    endfunction

    // Check a HIT bin's step and fade against the stored samples and fill its gauge input
    function void check_demod(int unsigned n, int b, jd_pulse_cfg cfg, record_t old_rec, record_t nr,
                              inout jd_gauge_in_t in);
      longint zr, zi;
      real mag, angle, err, thresh;
      int step;
      zr = longint'(nr.prev_x.i) * old_rec.prev_x.i + longint'(nr.prev_x.q) * old_rec.prev_x.q +
          longint'(nr.prev_y.i) * old_rec.prev_y.i + longint'(nr.prev_y.q) * old_rec.prev_y.q;
      zi = longint'(nr.prev_x.q) * old_rec.prev_x.i - longint'(nr.prev_x.i) * old_rec.prev_x.q +
          longint'(nr.prev_y.q) * old_rec.prev_y.i - longint'(nr.prev_y.i) * old_rec.prev_y.q;
      mag = $sqrt(real'(zr) * real'(zr) + real'(zi) * real'(zi));
      thresh = real'(cfg.fade_thresh);
      step = int'(nr.phase - old_rec.phase);
      in.faded = nr.faded;
      in.phase = nr.phase;
      in.y_old = int'(old_rec.hp);
      in.step = step;

      // Fade decision, either way inside the magnitude's own error
      if (zr == 0 && zi == 0 && !nr.faded) demod_error($sformatf("pulse %0d bin %0d: z = 0 not faded", n, b));
      if (mag > 0 && mag < thresh * (1.0 - 1.0e-4) && !nr.faded)
        demod_error($sformatf("pulse %0d bin %0d: |z| %0.1f below %0.0f not faded", n, b, mag, thresh));
      if (mag > thresh * (1.0 + 1.0e-4) && nr.faded)
        demod_error($sformatf("pulse %0d bin %0d: |z| %0.1f above %0.0f faded", n, b, mag, thresh));
      if (nr.faded) begin
        if (step != 0) demod_error($sformatf("pulse %0d bin %0d: faded with phase change %0d", n, b, step));
        in.step = 0;
        return;
      end

      // Step within the specified angle error, exact on the real axis
      if (step < -32768 || step > 32767) begin
        demod_error($sformatf("pulse %0d bin %0d: phase change %0d is no 16-bit step", n, b, step));
        return;
      end
      if (zi == 0 && zr < 0 && step != -32768)
        demod_error($sformatf("pulse %0d bin %0d: step %0d on the negative real axis", n, b, step));
      if (zi == 0 && zr > 0 && step != 0)
        demod_error($sformatf("pulse %0d bin %0d: step %0d on the positive real axis", n, b, step));
      angle = $atan2(real'(zi), real'(zr)) * 65536.0 / 6.283185307179586;
      err = real'(step) - angle;
      if (err > 32768.0) err -= 65536.0;
      if (err < -32768.0) err += 65536.0;
      if (err > 1.2 || err < -1.2)
        demod_error($sformatf("pulse %0d bin %0d: step %0d, angle of z %0.2f", n, b, step, angle));
    endfunction

    // Index the write log by burst, in pulse order
    function void index_writes(jd_pulse_cfg cfg);
      int unsigned bursts = cfg.win_length / 32;
      wr_index = new[bursts];
      foreach (env.mem.wr_log[i]) begin
        longint offset = longint'(env.mem.wr_log[i].addr) - longint'(cfg.state_base);
        int k;
        if (offset < 0 || offset / 512 >= bursts) continue;
        k = int'(offset / 512);
        wr_index[k].push_back(i);
      end
    endfunction

    // Compare one trace with the model, allowing host loss only as whole owed beats
    function void compare_trace(jd_trace tr, jd_gauge_pulse exp, int unsigned n, int unsigned ovr_expected);
      jd_pulse_cfg cfg = exp.cfg;
      int unsigned length = cfg.win_length;
      int unsigned beats = (length + 7) / 8;
      int unsigned owed_sure = 0, owed_maybe = 0, errors = 0;
      string who = $sformatf("pulse %0d", n);

      // Header
      check(tr.flags[3] == exp.reinit, $sformatf("%s: header reinit flag %0d, expected %0d", who, tr.flags[3], exp.reinit));
      if (!exp.reinit)
        check(tr.flags[4] == exp.hp_reset, $sformatf("%s: header high-pass reset flag %0d, expected %0d", who,
                                                     tr.flags[4], exp.hp_reset));
      check(tr.out_mode == cfg.out_mode && tr.avg_log2 == cfg.avg_log2 && tr.hp_k == cfg.hp_k &&
            tr.gauge == cfg.gauge && tr.win_offset == cfg.win_offset && tr.win_length == cfg.win_length,
            $sformatf("%s: header mode %0d avg %0d k %0d L %0d offset %0d length %0d, expected %s", who, tr.out_mode,
                      tr.avg_log2, tr.hp_k, tr.gauge, tr.win_offset, tr.win_length, cfg.describe()));
      if (tr.count != length || tr.samples.size() != length) begin
        check(0, $sformatf("%s: %0d samples, expected %0d", who, tr.samples.size(), length));
        return;
      end

      // Samples beat by beat
      for (int beat = 0; beat < int'(beats); beat++) begin
        int lanes = (int'(length) - 8 * beat > 8) ? 8 : int'(length) - 8 * beat;
        bit same = 1, all_invalid = 1, model_valid = 0;
        for (int lane = 0; lane < lanes; lane++) begin
          int b = 8 * beat + lane;
          if (tr.samples[b] != exp.value[b]) same = 0;
          if (tr.samples[b] != -32768) all_invalid = 0;
          if (exp.value[b] != -32768) model_valid = 1;
        end
        totals.samples_checked += lanes;
        if (same && !(all_invalid && lanes == 8 && beat != int'(beats) - 1)) begin
          for (int lane = 0; lane < lanes; lane++) if (exp.value[8*beat+lane] != -32768) totals.valid_samples++;
          continue;
        end
        if (all_invalid && lanes == 8 && beat != int'(beats) - 1) begin
          if (model_valid) owed_sure++;
          else owed_maybe++;
          continue;
        end
        for (int lane = 0; lane < lanes; lane++) begin
          int b = 8 * beat + lane;
          if (tr.samples[b] != exp.value[b]) begin
            errors++;
            if (errors <= 6)
              check(0, $sformatf("%s bin %0d: sample %0d, expected %0d (pair %0d, w %0d)", who, b, tr.samples[b],
                                 exp.value[b], exp.pair_good[b], exp.w[b]));
          end
        end
      end
      if (errors > 6) check(0, $sformatf("%s: %0d sample mismatches in all", who, errors));

      // Trailer
      check(tr.host_lost % 8 == 0 && tr.host_lost >= 8 * owed_sure && tr.host_lost <= 8 * (owed_sure + owed_maybe),
            $sformatf("%s: lost count %0d, owed beats %0d certain and %0d possible", who, tr.host_lost, owed_sure,
                      owed_maybe));
      check(tr.stream_invalid == exp.stream_count, $sformatf("%s: streamer-invalidated %0d, expected %0d", who,
                                                             tr.stream_invalid, exp.stream_count));
      check(tr.other_invalid == exp.other_count, $sformatf("%s: other invalid %0d, expected %0d", who,
                                                           tr.other_invalid, exp.other_count));
      check(tr.faded == exp.faded_count, $sformatf("%s: faded %0d, expected %0d", who, tr.faded, exp.faded_count));
      check(tr.ovr == ovr_expected, $sformatf("%s: overranged %0d, expected %0d", who, tr.ovr, ovr_expected));
      totals.host_lost += tr.host_lost;
    endfunction

    // Model the last arming again with the high-pass state carried from pulse to pulse by the model, not read back
    // from memory, and note each bin's y0
    function void chain_model(output jd_gauge_pulse chain[], output int y_before[][]);
      int state[];
      chain = new[inputs.size()];
      y_before = new[inputs.size()];
      foreach (inputs[n]) begin
        jd_gauge_in_t in[];
        in = inputs[n];
        if (state.size() != in.size()) state = new[in.size()];
        y_before[n] = new[in.size()];
        foreach (in[b]) begin
          in[b].y_old = state[b];
          y_before[n][b] = results[n].hp_reset ? 0 : state[b];
        end
        chain[n] = jd_gauge_model::run(results[n].cfg, results[n].reinit, results[n].hp_reset, in);
        state = chain[n].hp;
      end
    endfunction

    // Model every pulse of the arming and compare records, traces and counters
    task check_gauge_run(string label);
      int unsigned pulses = totals.pulses;
      int last_index = -1;
      logic [31:0] count, late, skipped, stale, rerr;
      index_writes(run_cfg);
      results = new[pulses];
      trace_of = new[pulses];
      hp_written = new[pulses];
      inputs = new[pulses];
      foreach (trace_of[n]) trace_of[n] = -1;

      // Received traces in order, by pulse index
      for (int i = int'(trace_base); i < env.sink.traces.size(); i++) begin
        int index = int'(env.sink.traces[i].pulse_index);
        check(index > last_index, $sformatf("trace with pulse index %0d after %0d", index, last_index));
        last_index = index;
        if (index < int'(pulses)) trace_of[index] = i;
        else check(0, $sformatf("trace with pulse index %0d of %0d launched", index, pulses));
        totals.traces++;
      end
      totals.skipped_traces = pulses - totals.traces;

      for (int n = 0; n < int'(pulses); n++) begin
        jd_pulse_cfg cfg = cfg_of(n);
        bit reinit = n == 0;
        bit hp_reset = n > 0 && cfg.filter_differs(cfg_of(n - 1));
        jd_gauge_in_t in[];
        record_t written[];
        jd_gauge_pulse exp;
        int unsigned hp_errors = 0, ovr = 0;
        longint c0 = window_start(n, cfg);
        gather(n, cfg, reinit, in, written);
        inputs[n] = in;
        exp = jd_gauge_model::run(cfg, reinit, hp_reset, in);
        results[n] = exp;
        hp_written[n] = new[cfg.win_length];

        // Written high-pass state
        for (int b = 0; b < int'(cfg.win_length); b++) begin
          hp_written[n][b] = int'(written[b].hp);
          if (int'(written[b].hp) != exp.hp[b]) begin
            hp_errors++;
            if (hp_errors <= 4)
              check(0, $sformatf("pulse %0d bin %0d: written y %0d, expected %0d (hit %0d faded %0d pair %0d y_old %0d)",
                                 n, b, written[b].hp, exp.hp[b], in[b].hit, in[b].faded, exp.pair_good[b],
                                 in[b].y_old));
          end
          if (full_scale.exists(c0 + 2 * b) || full_scale.exists(c0 + 2 * b + 1)) ovr++;
        end
        if (hp_errors > 4) check(0, $sformatf("pulse %0d: %0d written y mismatches in all", n, hp_errors));
        totals.faded += exp.faded_count;
        totals.stream_invalid += exp.stream_count;
        totals.other_invalid += exp.other_count;

        // Trace of the pulse, if it started
        if (trace_of[n] >= 0) compare_trace(env.sink.traces[trace_of[n]], exp, n, ovr);
        if (n < 3 || n == int'(pulses) - 1 || trace_of[n] < 0)
          $display("[%0d] %s pulse %0d: %s, model stream %0d other %0d faded %0d", env.cycle, label, n,
                   trace_of[n] >= 0 ? env.sink.traces[trace_of[n]].describe() : "no trace", exp.stream_count,
                   exp.other_count, exp.faded_count);
      end

      // Counters of the arming
      reg_read(RegCntFade, count);
      check(count == totals.faded, $sformatf("CNT_FADE %0d, expected %0d", count, totals.faded));
      reg_read(RegCntLate, late);
      reg_read(RegCntSkipped, skipped);
      reg_read(RegCntStale, stale);
      reg_read(RegCntRerrBin, rerr);
      check(late + skipped + stale + rerr == totals.stream_invalid,
            $sformatf("late %0d + skipped %0d + stale %0d + R error %0d bins, expected %0d streamer-invalidated", late,
                      skipped, stale, rerr, totals.stream_invalid));
      reg_read(RegCntHostLost, count);
      check(count == totals.host_lost, $sformatf("CNT_HOST_LOST %0d, trailers sum to %0d", count, totals.host_lost));
      reg_read(RegCntTraceSkipped, count);
      check(count == totals.skipped_traces, $sformatf("CNT_TRACE_SKIPPED %0d, %0d pulses without a trace", count,
                                                      totals.skipped_traces));
      $display("[%0d] %s: %0d pulses, %0d traces, %0d skipped, %0d samples compared (%0d valid), faded %0d, streamer-invalidated %0d, other invalid %0d, lost %0d",
               env.cycle, label, pulses, totals.traces, totals.skipped_traces, totals.samples_checked,
               totals.valid_samples, totals.faded, totals.stream_invalid, totals.other_invalid, totals.host_lost);
    endtask
