// Testbench tasks shared by the tests

    function void check(bit condition, string what);
      if (!condition) begin
        failures++;
        if (failures <= 40) $display("[%0d] CHECK FAILED: %s", env.cycle, what);
      end
    endfunction

    task wait_cycles(longint unsigned count);
      repeat (count) @(posedge bus.clk);
    endtask

    // Hold the block and its partners in reset
    task reset_block(int unsigned cycles, bit cut_frame = 0);
      bus.rst_n <= 1'b0;
      @(posedge bus.clk);
      env.reset(cut_frame);
      repeat (cycles) @(posedge bus.clk);
      bus.rst_n <= 1'b1;

      // Return in cycle R - 1 so that the next setup phase falls in cycle R
      @(posedge bus.clk);
    endtask

    task apb_access(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                              output bit err);
      // Queue at the falling edge so the driver starts at the next rising edge
      @(negedge bus.clk);
      apb_transfer(write, addr, data, rdata, err);
    endtask

    // Queue one transfer now and wait for its end
    task apb_transfer(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata, output bit err);
      int unsigned ticket;
      ticket = env.apb.push(write, addr, data, 4'hF);
      while (env.apb.completed < ticket) @(posedge bus.clk);
      rdata = env.apb.last_rdata;
      err = env.apb.last_err;
    endtask

    task reg_write(logic [11:0] addr, logic [31:0] data, bit expect_err = 0);
      logic [31:0] unused;
      bit err;
      apb_access(1, addr, data, unused, err);
      check(err == expect_err, $sformatf("APB write 0x%03h PSLVERR %0d, expected %0d", addr, err, expect_err));
    endtask

    task reg_read(logic [11:0] addr, output logic [31:0] data);
      bit err;
      apb_access(0, addr, 32'h0, data, err);
      check(!err, $sformatf("APB read 0x%03h PSLVERR", addr));
    endtask

    task reg_expect(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
      logic [31:0] data;
      reg_read(addr, data);
      check((data & mask) == (expected & mask), $sformatf("register 0x%03h reads 0x%08h, expected 0x%08h",
                                                          addr, data & mask, expected & mask));
    endtask

    // Wait until a register field matches or the cycle budget runs out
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

    task wait_traces(int unsigned count, longint unsigned budget);
      longint unsigned start = env.cycle;
      while (env.sink.traces.size() < count && env.cycle - start < budget) wait_cycles(64);
      check(env.sink.traces.size() >= count,
            $sformatf("%0d traces after %0d cycles, expected %0d", env.sink.traces.size(), budget, count));
    endtask

    // Report the partners' own checks and the verdict
    task finish_test();
      wait_cycles(4);
      if (env.mem.errors != 0) begin
        failures += env.mem.errors;
        $display("AXI memory checker: %0d errors", env.mem.errors);
        foreach (env.mem.messages[i]) $display("  %s", env.mem.messages[i]);
      end
      if (env.sb.errors != 0) begin
        failures += env.sb.errors;
        $display("scoreboard: %0d errors", env.sb.errors);
      end
      if (env.sink.errors != 0) begin
        failures += env.sink.errors;
        $display("stream parser: %0d errors", env.sink.errors);
      end
      if (jd_rand_stats::counts.size() != 0) jd_rand_stats::report();
      if (jd_rand_stats::failures != 0) begin
        failures += jd_rand_stats::failures;
        $display("random draws: %0d failed draws or rule checks", jd_rand_stats::failures);
      end
      $display("cycles %0d, AXI reads %0d writes %0d, peak outstanding %0d/%0d, traces %0d", env.cycle,
               env.mem.rd_bursts, env.mem.wr_bursts, env.mem.peak_rd_outstanding,
               env.mem.peak_wr_outstanding, env.sink.traces.size());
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

    // Write the shadow configuration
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
      reg_write(RegTraceStart, cfg.trace_start);
      reg_write(RegTraceCount, cfg.sel_count());
      reg_write(RegTraceStride, cfg.trace_stride);
      reg_write(RegGateBins, cfg.gate_bins);
      if (cfg.chirp) write_chirp_shadow(cfg);
    endtask

    // Write the shadow registers of the chirped launch and the compressor
    task write_chirp_shadow(jd_pulse_cfg cfg);
      reg_write(RegChirpF0, cfg.chirp_f0);
      reg_write(RegChirpRate, cfg.chirp_rate);
      reg_write(RegChirpBins, cfg.chirp_bins);
      reg_write(RegDacAmp, cfg.dac_amp);
      reg_write(RegCompBins, cfg.comp_bins);
      reg_write(RegCompSet, 32'(cfg.comp_set));
      reg_write(RegCompShift, cfg.comp_shift);
    endtask

    // Write a shadow set as drawn, including a trace count of 0
    task write_shadow_raw(jd_pulse_cfg cfg);
      write_shadow(cfg);
      if (cfg.trace_count == 0) reg_write(RegTraceCount, 32'h0);
    endtask

    // Tell the block the latencies of the external timing parts
    task write_latencies();
      reg_write(RegSerLatency, ser_latency);
      reg_write(RegDesLatency, des_latency);
      reg_write(RegPpsWidth, 64);
      reg_write(RegRefInterval, ref_interval_ns);
    endtask

    // Read the time base; the value belongs to the access cycle of the read
    task read_time(output longint sec, output longint ns, output longint unsigned at_cycle);
      logic [31:0] lo, hi, nsv, frac;
      reg_read(RegTimeSecLo, lo);

      // Take the setup phase as the cycle of the read; the access phase would put every pin edge one cycle early
      at_cycle = env.apb.done_cycle - 2;
      reg_read(RegTimeSecHi, hi);
      reg_read(RegTimeNs, nsv);
      reg_read(RegTimeFrac, frac);
      sec = {hi[15:0], lo};
      ns = nsv[29:0];
      time_ref = ((sec * 1_000_000_000 + ns) <<< 32) + longint'(frac);
      cycle_ref = at_cycle;
      $display("[%0d] time %0d s %0d ns %0d frac read in cycle %0d, %0d cycles after cycle R", env.cycle, sec, ns,
               frac, at_cycle, longint'(at_cycle) - env.cycle_r);
    endtask

    // Enable, then arm with t0 a given time ahead of now
    task enable_and_arm(longint unsigned lead_ns, output longint t0_sec, output longint t0_ns);
      longint sec, ns;
      longint unsigned at;
      logic [31:0] status;
      reg_write(RegCtrl, 32'h1);
      read_time(sec, ns, at);
      ns += lead_ns;
      while (ns >= 1_000_000_000) begin
        ns -= 1_000_000_000;
        sec++;
      end
      t0_sec = sec;
      t0_ns = ns;
      time_t0 = (t0_sec * 1_000_000_000 + t0_ns) <<< 32;
      reg_write(RegT0SecLo, 32'(sec));
      reg_write(RegT0SecHi, 32'(sec >> 32));
      reg_write(RegT0Ns, 32'(ns));
      env.model.rearm();
      model_log.delete();
      arm_launch = env.launch_pin.rises.size();
      arm_trace = env.sink.traces.size();
      arm_write = env.mem.wr_log.size();
      launch_core.delete();
      reg_write(RegCmd, 32'h1 << CmdArm);
      reg_read(RegApplyStatus, status);
      check(status[8] && !status[9], $sformatf("ARM not accepted, APPLY_STATUS 0x%08h", status));
      $display("[%0d] armed, t0 = %0d s %0d ns", env.cycle, t0_sec, t0_ns);
    endtask

    // Check that every output PPS edge at the pin falls within one bin before its boundary
    function void check_pps(longint interval_ns, int unsigned width_bins, longint after_cycle);
      int unsigned seen = 0;
      longint interval = interval_ns <<< 32;
      foreach (env.pps_pin.pulses[i]) begin
        longint pin = env.pps_pin.pulses[i].rise;
        longint edge_time = time_ref + (pin - 8 * longint'(cycle_ref)) * BinTu;
        longint boundary = ((edge_time + interval / 2) / interval) * interval;
        longint lead = boundary - edge_time;
        if (pin < 8 * after_cycle) continue;
        seen++;
        check(lead >= 0 && lead < BinTu, $sformatf("PPS edge at the pin %0d ps before its boundary %0d ns",
                                                   (lead * 1000) >>> 32, boundary >>> 32));
        check(env.pps_pin.pulses[i].fall - pin == longint'(width_bins),
              $sformatf("PPS width %0d bins, expected %0d", env.pps_pin.pulses[i].fall - pin, width_bins));
      end
      check(seen >= 2, $sformatf("%0d output PPS edges seen", seen));
      $display("[%0d] %0d output PPS edges checked against their boundaries", env.cycle, seen);
    endfunction

    // Grid time of point k, each interval set by the period of the pulse that opens it
    function longint grid_time(int unsigned k, jd_pulse_cfg cfg);
      longint grid = time_t0;
      for (int n = 0; n < int'(k); n++) begin
        jd_pulse_cfg pcfg = n < period_of.size() ? period_of[n] : cfg;
        grid += (longint'(pcfg.period_ns) <<< 32) + longint'(pcfg.period_frac);
      end
      return grid;
    endfunction

    // Add up the time steps that the time base shows at a pin position
    function longint steps_before(longint pin);
      longint sum = 0;
      foreach (step_cycle[i]) if (pin >= 8 * step_cycle[i]) sum += step_tu[i];
      return sum;
    endfunction

    // Check the launch edge at the pin and the header time against grid point k
    function void check_launch(int unsigned k, jd_trace tr, jd_pulse_cfg cfg);
      longint pin = env.launch_pin.rises[arm_launch + k];
      longint edge_time = time_ref + (pin - 8 * longint'(cycle_ref)) * BinTu + steps_before(pin);
      longint grid = grid_time(k, cfg);
      longint lead = grid - edge_time;
      longint edge_ns = edge_time >>> 32;
      longint residual = lead >>> 16;
      check(lead >= 0 && lead <= BinTu, $sformatf("pulse %0d: launch edge %0d ps before its grid time, not within one bin",
                                                k, (lead * 1000) >>> 32));
      if (arm_launch + k < env.launch_pin.pulses.size())
        check(env.launch_pin.pulses[arm_launch + k].fall - pin == longint'(cfg.gate_width()),
              $sformatf("pulse %0d: gate %0d bins, expected %0d", k,
                        env.launch_pin.pulses[arm_launch + k].fall - pin, cfg.gate_width()));
      check(tr.sec == 48'(edge_ns / 1_000_000_000) && tr.ns == 30'(edge_ns % 1_000_000_000),
            $sformatf("pulse %0d: header time %0d s %0d ns, edge at the pin %0d ns", k, tr.sec, tr.ns, edge_ns));
      check(longint'(tr.residual) >= residual - 1 && longint'(tr.residual) <= residual + 1,
            $sformatf("pulse %0d: header residual %0d, expected %0d", k, tr.residual, residual));
    endfunction

    // Model pulse k from its launch and compare its trace. The configuration of the pulse after it, when given,
    // places that launch's increment load, which can fall in pulse k's last bins.
    task check_pulse(int unsigned k, jd_trace tr, jd_pulse_cfg cfg, ref bit stream_bad[],
                               output jd_expected exp, output real xr[], output real xi[], output real yr[],
                               output real yi[], input jd_pulse_cfg next_cfg = null);
      longint launch_pos = env.launch_pin.rises[arm_launch + k] - longint'(env.ser_latency);

      // Note this launch and the next one before the pulse is modelled
      if (next_cfg != null && arm_launch + k + 1 < env.launch_pin.rises.size()) begin
        void'(env.front.note_launch(cfg, launch_pos));
        void'(env.front.note_launch(next_cfg, env.launch_pin.rises[arm_launch + k + 1] - longint'(env.ser_latency)));
      end
      exp = env.model_launch(cfg, launch_pos, stream_bad);
      xr = env.bin_xr;
      xi = env.bin_xi;
      yr = env.bin_yr;
      yi = env.bin_yi;
      launch_core.push_back(launch_pos);
      model_log.push_back(exp);
      if (tr == null) begin
        $display("[%0d] pulse %0d: no trace, modelled only", env.cycle, k);
        return;
      end
      env.sb.compare(tr, exp, k, env.front.align);
      check_launch(k, tr, cfg);
      $display("[%0d] pulse %0d: %s", env.cycle, k, tr.describe());
    endtask

    // Records written back for each pulse, taken from the memory's write log
    typedef struct {
      record_t rec[];
      bit seen[];
    } pulse_records_t;

    task collect_records(jd_pulse_cfg cfg, int unsigned pulses, output pulse_records_t out[]);
      int unsigned count[longint];
      int unsigned bursts = cfg.win_length / 32;
      tag_t tag0 = '0;
      bit have_tag0 = 0;
      out = new[pulses];
      foreach (out[n]) begin
        out[n].rec = new[cfg.win_length];
        out[n].seen = new[cfg.win_length];
      end
      for (int i = int'(arm_write); i < env.mem.wr_log.size(); i++) begin
        longint offset = longint'(env.mem.wr_log[i].addr) - longint'(cfg.state_base);
        longint burst = offset / 512;
        int unsigned n;
        tag_t tag = env.mem.wr_log[i].data[0][5:2];
        if (offset < 0 || burst >= bursts) continue;
        n = count.exists(burst) ? count[burst] : 0;

        // Move past pulses whose write of this burst never came, known from the tag of the first write
        if (!have_tag0) begin
          tag0 = tag;
          have_tag0 = 1;
        end
        while (n < pulses && tag_t'(tag0 + n) != tag) n++;
        count[burst] = n + 1;
        if (n >= pulses) continue;
        for (int beat = 0; beat < 16; beat++)
          for (int half = 0; half < 2; half++) begin
            int b = int'(burst) * 32 + beat * 2 + half;
            out[n].rec[b] = record_t'(env.mem.wr_log[i].data[beat][128*half+:128]);
            out[n].seen[b] = 1;
          end
      end
    endtask

    // Check the written records of pulse n against the model's samples and flags
    function void check_records(int unsigned n, ref pulse_records_t recs[], ref real xr[], ref real xi[],
                                          ref real yr[], ref real yi[], jd_expected exp, ref bit stream_bad[],
                                          output int unsigned bad);
      int unsigned length = exp.cfg.win_length;
      real tolerance = exp.cfg.chirp ? exp.sample_tolerance : SampleTolerance;
      tag_t tag0 = recs[0].rec[0].tag;
      bad = 0;
      for (int b = 0; b < int'(length); b++) begin
        record_t r = recs[n].rec[b];
        real got[4], want[4];
        if (!recs[n].seen[b] && records_may_drop) begin
          missing_records++;
          continue;
        end
        if (!recs[n].seen[b]) begin
          bad++;
          if (bad <= 3) check(0, $sformatf("pulse %0d bin %0d: record never written", n, b));
          continue;
        end
        got = '{real'(r.prev_x.i), real'(r.prev_x.q), real'(r.prev_y.i), real'(r.prev_y.q)};
        want = '{xr[b], xi[b], yr[b], yi[b]};
        for (int i = 0; i < 4; i++) begin
          real diff = got[i] - want[i];
          real mag = $sqrt(xr[b] * xr[b] + xi[b] * xi[b] + yr[b] * yr[b] + yi[b] * yi[b]);
          if (diff < 0) diff = -diff;
          if (diff > tolerance + 1.0e-3 * mag) begin
            bad++;
            if (bad <= 3)
              check(0, $sformatf("pulse %0d bin %0d: stored sample %0d is %0.1f, model %0.2f", n, b, i, got[i],
                                 want[i]));
          end
        end
        if (r.tag != tag_t'(tag0 + n) || r.reinit != (exp.reinit || (b < stream_bad.size() && stream_bad[b]))) begin
          bad++;
          if (bad <= 3)
            check(0, $sformatf("pulse %0d bin %0d: record tag %0d reinit %0d, expected tag %0d reinit %0d", n, b,
                               r.tag, r.reinit, tag_t'(tag0 + n),
                               exp.reinit || (b < stream_bad.size() && stream_bad[b])));
        end
      end
      if (bad > 3) check(0, $sformatf("pulse %0d: %0d record mismatches in all", n, bad));
    endfunction
