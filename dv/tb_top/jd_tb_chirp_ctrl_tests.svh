// Chirp-mode launch, DAC and register tests

    // One launch's waveform, silent from stop_cycle on when the launch was cancelled
    typedef struct {
      jd_dac_model::pulse_t wave;
      longint stop_cycle;
    } dac_pulse_t;

    localparam longint NeverStops = 64'h7FFF_FFFF_FFFF_FFFF;
    localparam int DacTolerance = 2;
    localparam int unsigned HScale = 65536;
    localparam int unsigned HRange = 131071;

    // Nonzero words of aom_dac_o by port cycle
    logic [AdcLanes-1:0][AomDacWidth-1:0] dac_words[longint];
    bit dac_logging;
    int unsigned dac_reset_words;
    longint dac_log_first;
    jd_dac_model dac_model;
    int unsigned dac_latency;

    // Figures of the last DAC comparison
    int unsigned dac_compared;
    int unsigned dac_cut;
    int dac_peak;

    // Log every nonzero DAC word from now on, and every nonzero word while the block is held in reset
    task start_dac_log();
      if (!$value$plusargs("dac_latency=%d", dac_latency)) dac_latency = 0;
      if (dac_model == null) dac_model = new(env.front);
      dac_words.delete();
      dac_reset_words = 0;
      dac_log_first = longint'(env.cycle);
      if (dac_logging) return;
      dac_logging = 1;
      fork
        begin
          bit was_reset = 0;
          forever begin
            @(negedge bus.clk);

            // Skip the first edge in reset, whose word can still be the one before the reset
            if (env.in_reset && was_reset && env.aom_dac != '0) dac_reset_words++;
            was_reset = env.in_reset;
            if (env.aom_dac != '0) dac_words[longint'(env.cycle) - 1] = env.aom_dac;
          end
        end
      join_none
    endtask

    function int dac_sample(longint c, int unsigned lane);
      if (!dac_words.exists(c)) return 0;
      return int'($signed(dac_words[c][lane]));
    endfunction

    // Compare every DAC word from one port cycle to another with the model, and expect 0 outside the pulses
    function void check_dac(longint first, longint last, ref dac_pulse_t pulses[$], input string what);
      bit claimed[longint];
      int unsigned bad = 0;
      dac_compared = 0;
      dac_cut = 0;
      dac_peak = 0;
      foreach (pulses[n]) begin
        jd_dac_model::pulse_t wave = pulses[n].wave;
        longint c_first = wave.origin >>> 3;
        longint c_last = (wave.origin + wave.length - 1) >>> 3;
        check(c_first >= first && c_last <= last,
              $sformatf("%s: pulse %0d spans cycles %0d to %0d, outside the logged span", what, n, c_first, c_last));
        for (longint c = c_first; c <= c_last; c++) begin
          claimed[c] = 1;
          for (int unsigned lane = 0; lane < AdcLanes; lane++) begin
            int got = dac_sample(c, lane);
            int want, err;
            if (!jd_dac_model::covers(wave, c, lane)) begin
              if (got != 0) begin
                bad++;
                if (bad <= 8)
                  check(0, $sformatf("%s: pulse %0d cycle %0d lane %0d: DAC %0d outside the pulse", what, n, c,
                                     lane, got));
              end
              continue;
            end
            if (c >= pulses[n].stop_cycle) begin
              if (got != 0) begin
                bad++;
                if (bad <= 8)
                  check(0, $sformatf("%s: pulse %0d cycle %0d lane %0d: DAC %0d after the cancel took effect", what,
                                     n, c, lane, got));
              end
              continue;
            end
            want = dac_model.expected(wave, c, lane);
            err = got > want ? got - want : want - got;

            // Let a cancelled launch stop before d + 3, but only to 0
            if (pulses[n].stop_cycle != NeverStops && got == 0 && err > DacTolerance) begin
              dac_cut++;
              continue;
            end
            dac_compared++;
            if (err > dac_peak) dac_peak = err;
            if (err > DacTolerance) begin
              bad++;
              if (bad <= 8)
                check(0, $sformatf("%s: pulse %0d cycle %0d lane %0d: DAC %0d, model %0d (%0.3f)", what, n, c, lane,
                                   got, want, dac_model.value(wave, c, lane)));
            end
          end
        end
      end
      foreach (dac_words[c]) begin
        if (c < first || c > last || claimed.exists(c)) continue;
        bad++;
        if (bad <= 8)
          check(0, $sformatf("%s: DAC word %h in cycle %0d, outside every pulse", what, dac_words[c], c));
      end
      if (bad > 8) check(0, $sformatf("%s: %0d DAC samples wrong in all", what, bad));
      $display("[%0d] %s: %0d pulses, %0d DAC samples within the pulses compared, peak error %0d LSB (limit %0d), %0d samples of cancelled pulses stopped early, %0d wrong",
               env.cycle, what, pulses.size(), dac_compared, dac_peak, DacTolerance, dac_cut, bad);
    endfunction

    // Issue transfers back to back, one setup phase every two cycles, and keep each answer. With stop_when_taken
    // no transfer is added after the first write that is answered without PSLVERR.
    task apb_stream(bit write[$], logic [11:0] addr[$], logic [31:0] data[$], bit stop_when_taken,
                    output bit err[$], output longint setup[$], output logic [31:0] rdata[$]);
      int unsigned total = addr.size();
      int unsigned pushed = 0;
      int unsigned done = 0;
      int unsigned base;
      bit stop = 0;
      err.delete();
      setup.delete();
      rdata.delete();
      @(negedge bus.clk);
      check(env.apb.completed == env.apb.issued, "APB requester busy before a stream of transfers");
      base = env.apb.completed;
      while (pushed < total && pushed < 2) begin
        void'(env.apb.push(write[pushed], addr[pushed], data[pushed], 4'hF));
        pushed++;
      end
      while (done < pushed) begin
        @(negedge bus.clk);
        if (env.apb.completed == base + done) continue;
        err.push_back(env.apb.last_err);
        setup.push_back(longint'(env.apb.done_cycle) - 2);
        rdata.push_back(env.apb.last_rdata);
        if (stop_when_taken && write[done] && !env.apb.last_err) stop = 1;
        done++;
        if (!stop && pushed < total) begin
          void'(env.apb.push(write[pushed], addr[pushed], data[pushed], 4'hF));
          pushed++;
        end
      end
    endtask

    // Write a list of registers back to back, every write expected to be taken
    task write_stream(logic [11:0] addr[$], logic [31:0] data[$], string what);
      bit write[$];
      bit err[$];
      longint setup[$];
      logic [31:0] rdata[$];
      int unsigned refused = 0;
      foreach (addr[i]) write.push_back(1);
      apb_stream(write, addr, data, 0, err, setup, rdata);
      foreach (err[i]) if (err[i]) refused++;
      check(refused == 0, $sformatf("%s: %0d of %0d writes answered PSLVERR", what, refused, err.size()));
    endtask

    static function int unsigned reverse10(int unsigned a);
      int unsigned r = 0;
      for (int b = 0; b < 10; b++) r |= ((a >> b) & 1) << (9 - b);
      return r;
    endfunction

    // H of a reference that is an impulse of height HScale at bin delay: H(f) = HScale·e^(2πi·delay·f/1024),
    // stored at address a as H(rev(a))
    static function void h_delay(int unsigned delay, int unsigned a, output int hi, output int hq);
      real angle = 6.283185307179586 * real'(delay * reverse10(a) % 1024) / 1024.0;
      hi = int'($floor(real'(HScale) * $cos(angle) + 0.5));
      hq = int'($floor(real'(HScale) * $sin(angle) + 0.5));
    endfunction

    // Load one set with an impulse reference, so that with COMP_SHIFT 16 bin b is input bin b + delay
    task load_h_delay(int unsigned set, int unsigned delay);
      logic [11:0] addr[$];
      logic [31:0] data[$];
      int last_i = -1 << 20;
      addr.push_back(RegHAddr);
      data.push_back(32'(set << 10));
      for (int unsigned a = 0; a < 1024; a++) begin
        int hi, hq;
        h_delay(delay, a, hi, hq);
        if (hi != last_i) begin
          addr.push_back(RegHDataI);
          data.push_back(32'(hi) & 32'h3_FFFF);
          last_i = hi;
        end
        addr.push_back(RegHDataQ);
        data.push_back(32'(hq) & 32'h3_FFFF);
      end
      $display("[%0d] loading H set %0d with an impulse at bin %0d", env.cycle, set, delay);
      write_stream(addr, data, $sformatf("H set %0d", set));
      reg_expect(RegHAddr, 32'(set << 10));
    endtask

    // Write the chirp fields of the shadow set back to back
    task write_wave(jd_pulse_cfg cfg);
      logic [11:0] addr[$];
      logic [31:0] data[$];
      addr = '{RegChirpF0, RegChirpRate, RegChirpBins, RegDacAmp, RegCompBins, RegCompSet, RegCompShift};
      data = '{32'(cfg.chirp_f0), 32'(cfg.chirp_rate), 32'(cfg.chirp_bins), 32'(cfg.dac_amp), 32'(cfg.comp_bins),
               32'(cfg.comp_set), 32'(cfg.comp_shift)};
      write_stream(addr, data, "chirp fields of the shadow set");
    endtask

    static function string wave_text(jd_pulse_cfg cfg);
      return $sformatf("%s mode, f0 0x%08h rate 0x%08h chirp %0d bins amp %0d comp %0d bins set %0d shift %0d gate %0d",
                       cfg.chirp ? "chirp" : "gate", cfg.chirp_f0, cfg.chirp_rate, cfg.chirp_bins, cfg.dac_amp,
                       cfg.comp_bins, cfg.comp_set, cfg.comp_shift, cfg.gate_bins);
    endfunction

    // Reset, program both modes' fields and arm a run
    task wave_start(jd_pulse_cfg cfg, int h_delay_a, int h_delay_b, longint unsigned lead_ns);
      longint t0_sec, t0_ns;
      setup_scene(cfg, 1.0);
      reset_block(8);
      start_dac_log();
      $display("[%0d] %s, DAC latency %0d, serializer latency %0d", env.cycle, wave_text(cfg), dac_latency,
               ser_latency);
      load_coefficients(0, cfg.gate_bins, 1400.0 * 16.0 / real'(cfg.gate_bins));
      write_latencies();
      reg_write(RegDacLatency, dac_latency);
      reg_write(RegLaunchMode, 32'(cfg.chirp));
      reg_expect(RegStatus, 32'(cfg.chirp) << StatusLaunchMode, 32'h1 << StatusLaunchMode);
      if (h_delay_a >= 0) load_h_delay(0, h_delay_a);
      if (h_delay_b >= 0) load_h_delay(1, h_delay_b);
      write_shadow(cfg);
      write_wave(cfg);
      period_of.delete();
      period_of.push_back(cfg);
      enable_and_arm(lead_ns, t0_sec, t0_ns);
    endtask

    // Port cycle of the gate word of a launch seen at the pin
    function longint launch_cycle_of(longint pin);
      return (pin - longint'(ser_latency)) >>> 3;
    endfunction

    // Grid time minus the time of a pin position, in 2^-32 ns, which the launch rule keeps within one bin
    function longint grid_lead(int unsigned k, jd_pulse_cfg cfg, longint pin);
      return grid_time(k, cfg) - (time_ref + (pin - 8 * longint'(cycle_ref)) * BinTu);
    endfunction

    // Pin position of the edge that the launch rule gives grid point k
    function longint grid_pin(int unsigned k, jd_pulse_cfg cfg);
      return 8 * longint'(cycle_ref) + (grid_time(k, cfg) - time_ref) / BinTu;
    endfunction

    static function real lead_ps(longint lead);
      return real'(lead) * 1000.0 / 4294967296.0;
    endfunction

    // Fit the waveform's origin to the logged samples, within eight bins either side of the model's origin
    function int fit_origin(jd_dac_model::pulse_t wave, output int best_peak);
      int best = 0;
      best_peak = 1 << 30;
      for (int shift = -8; shift <= 8; shift++) begin
        jd_dac_model::pulse_t moved = wave;
        int peak = 0;
        moved.origin = wave.origin + shift;
        for (longint c = (moved.origin >>> 3) - 1; c <= ((moved.origin + moved.length) >>> 3) + 1; c++)
          for (int unsigned lane = 0; lane < AdcLanes; lane++) begin
            int err = dac_sample(c, lane) - dac_model.expected(moved, c, lane);
            if (err < 0) err = -err;
            if (err > peak) peak = err;
          end
        if (peak < best_peak) begin
          best_peak = peak;
          best = shift;
        end
      end
      return best;
    endfunction

    // Gate mode: the carrier while the gate is high at the pins, increment loads included, then a reset in
    // the middle of a pulse
    task test_dac_gate();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg cfg_next;
      dac_pulse_t pulses[$];
      int unsigned count = 5;
      longint first, reset_cycle;
      cfg.nco_inc = 32'h2FC0_0000;
      cfg.gate_bins = 400;
      cfg.dac_amp = 6000;
      cfg_next = cfg.copy();
      cfg_next.nco_inc = 32'h3050_0000;
      wave_start(cfg, -1, -1, 20000);
      first = dac_log_first;

      // Change the increment so that the last pulses load it inside their own waveform
      apply_after(1, cfg_next);
      wait_launch(count - 1);
      wait_cycles(200);
      for (int unsigned k = 0; k < count; k++) begin
        jd_pulse_cfg pcfg = k < 3 ? cfg : cfg_next;
        longint pin = env.launch_pin.rises[arm_launch + k];
        dac_pulse_t pulse;
        void'(env.front.note_launch(pcfg, pin - longint'(ser_latency)));
        pulse.wave = jd_dac_model::launch(pcfg, pin, dac_latency);
        pulse.stop_cycle = NeverStops;
        pulses.push_back(pulse);
        check(env.launch_pin.pulses[arm_launch + k].fall - pin == longint'(pcfg.gate_bins),
              $sformatf("pulse %0d: gate %0d bins at the pin, expected %0d", k,
                        env.launch_pin.pulses[arm_launch + k].fall - pin, pcfg.gate_bins));
        $display("[%0d] pulse %0d: gate edge at pin position %0d, increment 0x%08h, carrier from pin position %0d", env.cycle,
                 k, pin, pcfg.nco_inc, pulse.wave.origin + 4 * longint'(dac_latency));
      end
      check_dac(first, longint'(env.cycle) - 2, pulses, "gate mode");
      check(dac_compared >= count * cfg.gate_bins / 4, "too few DAC samples compared");

      // Reset in the middle of the next pulse: the port is 0 in reset and stays 0 after it
      wait_next_launch();
      reset_cycle = longint'(env.cycle);
      check(dac_words.exists(reset_cycle - 2), "no DAC word in the cycle before the reset, which should fall inside a pulse");
      $display("[%0d] reset in the middle of a gate-mode pulse", env.cycle);
      reset_block(10);
      wait_cycles(400);
      check(dac_reset_words == 0, $sformatf("%0d nonzero DAC words while the block was in reset", dac_reset_words));
      foreach (dac_words[c])
        if (c > reset_cycle) check(0, $sformatf("DAC word %h in cycle %0d after the reset", dac_words[c], c));
    endtask

    // Chirp mode at one DAC and serializer latency: every sample, the waveform's origin at the DAC pin and the
    // gate edge at the serializer pin against the grid
    task test_dac_chirp_lat();
      jd_pulse_cfg cfg = base_cfg();
      dac_pulse_t pulses[$];
      int unsigned count = 8;
      longint first;
      real worst_origin = 0.0, worst_gate = 0.0;

      // Move the edge by about 1.25 bins from one launch to the next, so that it takes every place in a sample
      cfg.period_ns = 10000;
      cfg.period_frac = 32'h9B00_0000;
      cfg.win_length = 512;
      cfg.trace_count = 0;
      cfg.chirp = 1;
      cfg.chirp_f0 = 32'sh1000_0000;
      cfg.chirp_rate = -32'sh1000_0000;
      cfg.chirp_bins = 128;
      cfg.dac_amp = 7000;
      cfg.comp_bins = 64;
      wave_start(cfg, 0, -1, 20000);
      first = dac_log_first;
      wait_launch(count - 1);
      wait_cycles(400);
      for (int unsigned k = 0; k < count; k++) begin
        longint pin = env.launch_pin.rises[arm_launch + k];
        longint gate_lead, origin_lead;
        int shift, peak;
        dac_pulse_t pulse;
        void'(env.front.note_launch(cfg, pin - longint'(ser_latency)));
        pulse.wave = jd_dac_model::launch(cfg, pin, dac_latency);
        pulse.stop_cycle = NeverStops;
        pulses.push_back(pulse);

        // Check the gate edge and width at the serializer pin
        gate_lead = grid_lead(k, cfg, pin);
        check(gate_lead >= 0 && gate_lead <= BinTu,
              $sformatf("pulse %0d: gate edge %0.1f ps before its grid time, not within one bin", k,
                        lead_ps(gate_lead)));
        check(env.launch_pin.pulses[arm_launch + k].fall - pin == longint'(cfg.gate_width()),
              $sformatf("pulse %0d: gate %0d bins at the pin, expected %0d", k,
                        env.launch_pin.pulses[arm_launch + k].fall - pin, cfg.gate_width()));

        // Fit the origin to the samples and take it to the DAC pin
        shift = fit_origin(pulse.wave, peak);
        origin_lead = grid_lead(k, cfg, pulse.wave.origin + shift + 4 * longint'(dac_latency));
        check(shift == 0 && peak <= DacTolerance,
              $sformatf("pulse %0d: samples fit an origin %0d bins from the model's, peak error %0d", k, shift, peak));
        check(origin_lead >= 0 && origin_lead <= BinTu,
              $sformatf("pulse %0d: chirp origin at the DAC pin %0.1f ps before its grid time, not within one bin", k,
                        lead_ps(origin_lead)));
        if (lead_ps(gate_lead) > worst_gate) worst_gate = lead_ps(gate_lead);
        if (lead_ps(origin_lead) > worst_origin) worst_origin = lead_ps(origin_lead);
        $display("[%0d] pulse %0d: edge in bin %0d, gate edge %0.1f ps and chirp origin %0.1f ps before the grid time at their pins, origin fit %0d bins, peak %0d LSB",
                 env.cycle, k, (pin - longint'(ser_latency)) & 7, lead_ps(gate_lead), lead_ps(origin_lead), shift,
                 peak);
      end
      check_dac(first, longint'(env.cycle) - 2, pulses, "chirp mode");
      check(dac_compared >= count * cfg.gate_width() / 4, "too few DAC samples compared");
      $display("DAC latency %0d, serializer latency %0d: worst gate edge %0.1f ps and worst chirp origin %0.1f ps before the grid (limit 234.4), DAC peak error %0d LSB (limit 2)",
               dac_latency, ser_latency, worst_gate, worst_origin, dac_peak);
    endtask

    // Compressor output bin of pulse k against its input model shifted by the set's impulse delay
    function int unsigned compare_compressed(int unsigned k, ref pulse_records_t recs[], ref real xr[], ref real xi[],
                                             ref real yr[], ref real yi[], input int unsigned delay,
                                             input int unsigned length, input bit report);
      int unsigned bad = 0;
      for (int unsigned b = 0; b < length; b++) begin
        record_t r = recs[k].rec[b];
        real got[4], want[4];
        int unsigned j = b + delay;
        if (!recs[k].seen[b]) begin
          bad++;
          if (report && bad <= 3) check(0, $sformatf("pulse %0d bin %0d: record never written", k, b));
          continue;
        end
        got = '{real'(r.prev_x.i), real'(r.prev_x.q), real'(r.prev_y.i), real'(r.prev_y.q)};
        want = '{xr[j], xi[j], yr[j], yi[j]};
        for (int i = 0; i < 4; i++) begin
          real diff = got[i] - want[i];
          real mag = $sqrt(xr[j] * xr[j] + xi[j] * xi[j] + yr[j] * yr[j] + yi[j] * yi[j]);
          if (diff < 0) diff = -diff;
          if (diff > SampleTolerance + 1.0e-3 * mag) begin
            bad++;
            if (report && bad <= 3)
              check(0, $sformatf("pulse %0d bin %0d: compressed part %0d is %0.1f, model %0.2f", k, b, i, got[i],
                                 want[i]));
            break;
          end
        end
      end
      if (report && bad > 3) check(0, $sformatf("pulse %0d: %0d bins differ from the model in all", k, bad));
      return bad;
    endfunction

    // DR-16: APPLY moves COMP_SET from A to B at launch n, and set A is written on every cycle until taken
    task test_chirp_set_switch();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg cfg_b;
      pulse_records_t recs[];
      int unsigned n = 2;
      int unsigned pulses = 4;
      int unsigned hammer_addr = 7;
      int unsigned delay_b = 5;
      int unsigned taken_at;
      int unsigned taken_count = 0;
      bit write[$];
      logic [11:0] addr[$];
      logic [31:0] data[$];
      bit err[$];
      longint setup[$];
      logic [31:0] rdata[$];
      logic [31:0] status;
      longint c_next, c0, last_input, last_output;
      bit found = 0;
      cfg.period_ns = 10000;
      cfg.win_length = 2048;
      cfg.trace_count = 0;
      cfg.chirp = 1;
      cfg.chirp_f0 = 32'sh0800_0000;
      cfg.chirp_rate = 32'sh0100_0000;
      cfg.chirp_bins = 64;
      cfg.comp_bins = 64;
      cfg.comp_shift = 16;
      wave_start(cfg, 0, int'(delay_b), 20000);

      // Switch to set B with an APPLY written after launch n - 1, so that launch n captures it
      wait_launch(n - 1);
      reg_read(RegStatus, status);
      check(status[StatusActiveCompSet] == 1'b0 && status[StatusCompBusy+:2] == 2'b01,
            $sformatf("STATUS 0x%08h before the switch, expected set A next and only set A busy", status));
      cfg_b = cfg.copy();
      cfg_b.comp_set = 1;
      write_wave(cfg_b);
      reg_write(RegHAddr, 32'(hammer_addr));
      reg_write(RegHDataI, 32'(-HRange) & 32'h3_FFFF);
      reg_write(RegCmd, 32'h1 << CmdApply);
      do reg_read(RegStatus, status); while (status[StatusApplyPending] && env.cycle < 200_000);
      wait_cycles(4);
      check(env.launch_pin.rises.size() == arm_launch + n + 1,
            $sformatf("APPLY captured with %0d launches since the arming, expected at launch %0d",
                      env.launch_pin.rises.size() - arm_launch, n));
      check(status[StatusActiveCompSet] == 1'b1, "STATUS.ACTIVE_COMP_SET is not B after the switch");
      check(status[StatusCompBusy+:2] == 2'b11,
            $sformatf("STATUS.COMP_BUSY %b after the switch, expected both sets busy", status[StatusCompBusy+:2]));
      $display("[%0d] APPLY captured at launch %0d, STATUS 0x%08h, writing set A on every cycle", env.cycle, n, status);

      // Write H_DATA_Q of set A back to back until one write is taken
      for (int i = 0; i < 8000; i++) begin
        write.push_back(1);
        addr.push_back(RegHDataQ);
        data.push_back(32'(HRange));
      end
      apb_stream(write, addr, data, 1, err, setup, rdata);
      foreach (err[i])
        if (!err[i]) begin
          if (!found) taken_at = i;
          found = 1;
          taken_count++;
        end else if (found) check(0, $sformatf("write %0d to set A refused after write %0d was taken", i, taken_at));
      check(found, $sformatf("none of %0d writes to set A was taken", err.size()));
      reg_read(RegStatus, status);
      check(status[StatusCompBusy+:2] == 2'b10,
            $sformatf("STATUS.COMP_BUSY %b once set A was written, expected only B busy", status[StatusCompBusy+:2]));
      reg_expect(RegHAddr, 32'(hammer_addr + taken_count));

      // Expect the next pulse's set to stay refused
      reg_write(RegHAddr, 32'(1 << 10));
      reg_write(RegHDataQ, 32'h0, 1);
      reg_expect(RegHAddr, 32'(1 << 10));

      // Wait for the trace of the pulse after the last one checked, so that every record checked is written
      wait_launch(pulses);
      wait_traces(arm_trace + pulses + 1, 40_000);
      drain();

      // Bound the first taken write: after launch n + 1 and after pulse n's last input bin, and no later than its
      // last output bin
      c_next = launch_cycle_of(env.launch_pin.rises[arm_launch + n + 1]);
      c0 = jd_ref_model::window_start(cfg, env.cycle_r, env.launch_pin.rises[arm_launch + n] - longint'(ser_latency));
      last_input = c0 + 91 + 2 * longint'(cfg.win_length + cfg.comp_bins - 2);
      last_output = c0 + 91 + 2 * longint'(cfg.win_length - 1) + longint'(CompLatency);
      if (found) begin
        $display("[%0d] %0d writes to set A refused, the first taken set up in cycle %0d: %0d cycles after launch %0d, %0d after pulse %0d's last input bin, %0d before its last output bin",
                 env.cycle, taken_at, setup[taken_at], setup[taken_at] - c_next, n + 1, setup[taken_at] - last_input,
                 n, last_output - setup[taken_at]);
        check(setup[taken_at] > c_next, "a write to set A was taken before launch n + 1");
        check(setup[taken_at] > last_input, "a write to set A was taken before pulse n's last input bin");
        check(setup[taken_at] <= last_output + 8, "set A stayed refused past pulse n's last output bin");
        check(taken_at > 0 && setup[0] < c_next, "the writes did not start before launch n + 1");
        for (int i = 1; i <= int'(taken_at); i++)
          check(setup[i] == setup[i-1] + 2, $sformatf("writes %0d and %0d not back to back", i - 1, i));
      end

      // Compare every bin of the pulses on set A with the input model, and the first pulse on set B with its delay
      collect_records(cfg, pulses, recs);
      foreach (env.launch_pin.rises[i])
        if (i >= int'(arm_launch) && i < int'(arm_launch + pulses))
          void'(env.front.note_launch(cfg, env.launch_pin.rises[i] - longint'(ser_latency)));
      for (int unsigned k = 0; k < pulses; k++) begin
        real xr[], xi[], yr[], yi[];
        bit ovr[];
        int unsigned delay = k <= n ? 0 : delay_b;
        int unsigned bad, other;
        env.front.run(cfg, env.launch_pin.rises[arm_launch + k] - longint'(ser_latency),
                      env.adc_log_start, env.adc_log_x, env.adc_log_y, xr, xi, yr, yi, ovr);
        bad = compare_compressed(k, recs, xr, xi, yr, yi, delay, cfg.win_length, 1);
        other = compare_compressed(k, recs, xr, xi, yr, yi, k <= n ? delay_b : 0, cfg.win_length, 0);
        $display("[%0d] pulse %0d on set %s: %0d of %0d bins differ from the model of its set, %0d from that of the other set",
                 env.cycle, k, k <= n ? "A" : "B", bad, cfg.win_length, other);
        check(other > cfg.win_length / 2, $sformatf("pulse %0d: the two sets' models are not told apart", k));
      end
    endtask

    // Writes and STATUS reads of a drain, by setup cycle
    typedef struct {
      longint setup;
      bit is_read;
      logic [11:0] addr;
      bit err;
      bit idle;
    } drain_access_t;

    // A write is refused when a later STATUS read still shows IDLE 0, and taken when an earlier one shows 1,
    // because STATUS.IDLE rises once in a drain
    function void check_idle_rule(ref drain_access_t log[$], input string what);
      foreach (log[i]) begin
        bit must_refuse = 0, must_take = 0;
        if (log[i].is_read) continue;
        foreach (log[j]) begin
          if (!log[j].is_read) continue;
          if (log[j].setup >= log[i].setup && !log[j].idle) must_refuse = 1;
          if (log[j].setup <= log[i].setup && log[j].idle) must_take = 1;
        end
        if (must_refuse)
          check(log[i].err, $sformatf("%s: write to 0x%03h set up in cycle %0d taken while STATUS.IDLE was 0", what,
                                      log[i].addr, log[i].setup));
        if (must_take)
          check(!log[i].err, $sformatf("%s: write to 0x%03h set up in cycle %0d refused after STATUS.IDLE read 1",
                                       what, log[i].addr, log[i].setup));
      end
    endfunction

    // DR-15: ENABLE cleared right after a launch in chirp mode
    task test_chirp_drain();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg gate_cfg;
      drain_access_t log[$];
      drain_access_t entry;
      int unsigned n = 2;
      int unsigned refused = 0;
      int unsigned h_taken = 0;
      longint c0, last_output, disable_cycle;
      longint idle_cycle = -1;
      longint taken_cycle = -1;
      logic [31:0] status, irq;
      jd_trace tr;
      cfg.period_ns = 10000;
      cfg.win_length = 1024;
      cfg.trace_count = 0;
      cfg.chirp = 1;
      cfg.chirp_f0 = -32'sh0400_0000;
      cfg.chirp_rate = 32'sh0200_0000;
      cfg.chirp_bins = 100;
      cfg.comp_bins = 64;
      wave_start(cfg, 0, 0, 20000);
      reg_write(RegIrqStatus, 32'hFFFF_FFFF);
      reg_write(RegHAddr, 32'h0);
      wait_launch(n);
      reg_write(RegCtrl, 32'h0);
      disable_cycle = longint'(env.apb.done_cycle) - 1;
      c0 = jd_ref_model::window_start(cfg, env.cycle_r, env.launch_pin.rises[arm_launch + n] - longint'(ser_latency));
      last_output = c0 + 91 + 2 * longint'(cfg.win_length - 1) + longint'(CompLatency);
      $display("[%0d] ENABLE cleared in cycle %0d, %0d cycles after launch %0d, whose last bin leaves the compressor in cycle %0d",
               env.cycle, disable_cycle, disable_cycle - launch_cycle_of(env.launch_pin.rises[arm_launch + n]), n,
               last_output);

      // Try LAUNCH_MODE and set A while the drain runs, with a STATUS read after each pair
      while (taken_cycle < 0 && env.cycle < disable_cycle + 40_000) begin
        logic [31:0] unused;
        apb_access(1, RegLaunchMode, 32'h0, unused, entry.err);
        entry.setup = longint'(env.apb.done_cycle) - 2;
        entry.is_read = 0;
        entry.addr = RegLaunchMode;
        log.push_back(entry);
        if (entry.err) refused++;
        else taken_cycle = entry.setup;
        if (h_taken == 0) begin
          apb_access(1, RegHDataQ, 32'h0, unused, entry.err);
          entry.setup = longint'(env.apb.done_cycle) - 2;
          entry.addr = RegHDataQ;
          log.push_back(entry);
          if (!entry.err) h_taken++;
        end
        reg_read(RegStatus, status);
        entry.setup = longint'(env.apb.done_cycle) - 2;
        entry.is_read = 1;
        entry.idle = status[StatusIdle];
        log.push_back(entry);
        if (status[StatusIdle] && idle_cycle < 0) idle_cycle = entry.setup;
        if (!status[StatusIdle])
          check(status[StatusCompBusy], $sformatf("STATUS 0x%08h during the drain: set A not busy", status));
      end
      check_idle_rule(log, "drain");
      check(idle_cycle >= 0, "STATUS.IDLE never rose after the drain");
      check(taken_cycle >= 0, "LAUNCH_MODE write never taken");
      check(refused > 0, "no LAUNCH_MODE write was refused during the drain");

      // Check that the last pulse's trace is whole and ends before STATUS.IDLE
      tr = trace_of(n);
      check(tr != null, $sformatf("trace %0d never arrived", n));
      if (tr != null) begin
        check(tr.count == cfg.win_length && tr.samples.size() == cfg.win_length && tr.win_length == cfg.win_length,
              $sformatf("trace %0d: count %0d, %0d samples, window %0d, expected %0d", n, tr.count, tr.samples.size(),
                        tr.win_length, cfg.win_length));
        check(tr.chirp == cfg.header_chirp(), $sformatf("trace %0d: chirp header fields 0x%06h, expected 0x%06h", n,
                                                        tr.chirp, cfg.header_chirp()));
        check(longint'(tr.end_cycle) < idle_cycle,
              $sformatf("STATUS.IDLE read 1 in cycle %0d, before the trailer of trace %0d in cycle %0d", idle_cycle, n,
                        tr.end_cycle));
        $display("[%0d] trace %0d: %s, trailer in cycle %0d", env.cycle, n, tr.describe(), tr.end_cycle);
      end
      check(!env.sink.in_frame() && env.sink.truncated == 0, "a trace was left open or cut by the drain");
      check(idle_cycle >= last_output + 512,
            $sformatf("STATUS.IDLE read 1 in cycle %0d, before the compressor's last output %0d plus 512", idle_cycle,
                      last_output));
      check(taken_cycle > last_output, "LAUNCH_MODE write taken while the pulse was in the compressor");
      $display("[%0d] %0d LAUNCH_MODE writes refused, STATUS.IDLE first read 1 in cycle %0d (%0d after the compressor's last output), LAUNCH_MODE taken in cycle %0d",
               env.cycle, refused, idle_cycle, idle_cycle - last_output, taken_cycle);

      // Expect gate mode, no set busy, IRQ IDLE and a writable set A
      reg_expect(RegLaunchMode, 32'h0);
      reg_read(RegStatus, status);
      check(status[StatusLaunchMode] == 1'b0 && status[StatusCompBusy+:2] == 2'b00,
            $sformatf("STATUS 0x%08h after the drain, expected gate mode and no set busy", status));
      reg_read(RegIrqStatus, irq);
      check(irq[IrqIdle], "IRQ IDLE not set by the drain");
      reg_expect(RegHAddr, 32'(h_taken));
      reg_write(RegHDataQ, 32'h0);
      reg_expect(RegHAddr, 32'(h_taken + 1));
      check(env.launch_pin.rises.size() == arm_launch + n + 1, "a launch left after ENABLE was cleared");

      // Arm the next run in gate mode
      gate_cfg = cfg.copy();
      gate_cfg.chirp = 0;
      period_of.delete();
      period_of.push_back(gate_cfg);
      begin
        longint t0_sec, t0_ns;
        enable_and_arm(20000, t0_sec, t0_ns);
      end
      wait_launch(0);
      wait_cycles(100);
      check(env.launch_pin.pulses[arm_launch].fall - env.launch_pin.rises[arm_launch] == longint'(gate_cfg.gate_bins),
            $sformatf("first launch after the mode change: gate %0d bins, expected the gate mode's %0d",
                      env.launch_pin.pulses[arm_launch].fall - env.launch_pin.rises[arm_launch], gate_cfg.gate_bins));
      drain();
    endtask

    // One APPLY in chirp mode, expected to pass or fail with the given reasons. An accepted set is listed with the
    // first launch that uses it.
    task apply_case(string what, jd_pulse_cfg cfg, logic [3:0] reasons, ref int unsigned cfg_from[$],
                    ref jd_pulse_cfg cfg_list[$]);
      logic [31:0] status, irq;
      int unsigned at;
      reg_write(RegIrqStatus, 32'h3);
      write_shadow(cfg);
      reg_write(RegCmd, 32'h1 << CmdApply);
      reg_poll(RegStatus, 32'h1 << StatusApplyPending, 0, 40_000, "APPLY capture");
      wait_cycles(20);
      at = env.launch_pin.rises.size() - arm_launch - 1;
      reg_read(RegApplyStatus, status);
      reg_read(RegIrqStatus, irq);
      if (reasons == 0) begin
        check(status[1:0] == 2'b01 && irq[IrqApplied] && !irq[IrqRejected],
              $sformatf("%s: APPLY_STATUS 0x%08h IRQ 0x%08h, expected the set accepted", what, status, irq));
        cfg_from.push_back(at + 1);
        cfg_list.push_back(cfg);
      end else begin
        check(status[1:0] == 2'b10 && status[7:4] == reasons && irq[IrqRejected] && !irq[IrqApplied],
              $sformatf("%s: APPLY_STATUS 0x%08h IRQ 0x%08h, expected rejected with reasons %b", what, status, irq,
                        reasons));
      end
      $display("[%0d] %s: captured at launch %0d, APPLY_STATUS 0x%08h", env.cycle, what, at, status);
      reg_read(RegStatus, status);
      check(status[StatusActiveCompSet] == cfg_list[$].comp_set,
            $sformatf("%s: STATUS.ACTIVE_COMP_SET %0d, expected %0d", what, status[StatusActiveCompSet],
                      cfg_list[$].comp_set));
    endtask

    // Each APPLY rejection of chirp mode, with a boundary that passes beside each that fails
    task test_chirp_apply_reject();
      jd_pulse_cfg cfg = base_cfg();
      jd_pulse_cfg bad;
      jd_pulse_cfg cfg_list[$];
      int unsigned cfg_from[$];
      logic [31:0] status;
      localparam logic [3:0] Window = 4'b0010;
      localparam logic [3:0] Field = 4'b1000;
      cfg.period_ns = 10000;
      cfg.win_length = 1024;
      cfg.chirp = 1;
      cfg.chirp_f0 = 32'sh0800_0000;
      cfg.chirp_bins = 64;
      cfg.comp_bins = 64;
      wave_start(cfg, 0, 0, 20000);
      cfg_from.push_back(0);
      cfg_list.push_back(cfg);

      // Try the failing cases, each also asking for set B and a longer chirp, which must not apply
      for (int i = 0; i < 12; i++) begin
        string what;
        logic [3:0] reasons = Field;
        bad = cfg.copy();
        bad.comp_set = 1;
        bad.chirp_bins = 80;
        case (i)
          0: begin bad.chirp_bins = 15; what = "CHIRP_BINS 15"; end
          1: begin bad.chirp_bins = 513; what = "CHIRP_BINS 513"; end
          2: begin bad.comp_bins = 15; what = "COMP_BINS 15"; end
          3: begin bad.comp_bins = 513; what = "COMP_BINS 513"; end
          4: begin bad.comp_shift = 15; what = "COMP_SHIFT 15"; end
          5: begin bad.chirp_f0 = 32'sh1800_0001; what = "sweep start +0x1800_0001"; end
          6: begin bad.chirp_f0 = -32'sh1800_0001; what = "sweep start -0x1800_0001"; end
          7: begin
            bad.chirp_bins = 64;
            bad.chirp_f0 = 32'sh1000_0000;
            bad.chirp_rate = 32'sh0800_0001;
            what = "sweep end just above +0x1800_0000";
          end
          8: begin
            bad.chirp_bins = 64;
            bad.chirp_f0 = -32'sh1000_0000;
            bad.chirp_rate = -32'sh0800_0001;
            what = "sweep end just below -0x1800_0000";
          end
          9: begin
            bad.chirp_bins = 512;
            bad.chirp_f0 = 32'sh1800_0000;
            bad.chirp_rate = 32'sh7FFF_FFFF;
            what = "sweep end far beyond, largest rate";
          end
          10: begin bad.win_offset = 4263; reasons = Window; what = "window one sample too long"; end
          default: begin
            bad.win_offset = 4262;
            bad.comp_bins = 65;
            reasons = Window;
            what = "window with one look-ahead bin too many";
          end
        endcase
        apply_case(what, bad, reasons, cfg_from, cfg_list);
      end

      // Apply the boundaries that pass, then the first set again
      for (int i = 0; i < 5; i++) begin
        string what;
        bad = cfg.copy();
        case (i)
          0: begin bad.win_offset = 4262; bad.chirp_bins = 80; what = "window exactly fitting"; end
          1: begin bad.chirp_f0 = 32'sh1800_0000; bad.chirp_bins = 96; what = "sweep start at +0x1800_0000"; end
          2: begin
            bad.chirp_f0 = 32'sh1000_0000;
            bad.chirp_rate = 32'sh0800_0000;
            bad.chirp_bins = 64;
            what = "sweep end at +0x1800_0000";
          end
          3: begin
            bad.chirp_bins = 16;
            bad.comp_bins = 512;
            bad.comp_shift = jd_apply_rules::MinCompShift;
            bad.comp_set = 1;
            what = $sformatf("CHIRP_BINS 16, COMP_BINS 512, COMP_SHIFT %0d, set B", bad.comp_shift);
          end
          default: begin bad.chirp_bins = 512; bad.comp_bins = 16; what = "CHIRP_BINS 512, COMP_BINS 16"; end
        endcase
        apply_case(what, bad, 4'b0000, cfg_from, cfg_list);
      end
      apply_case("first set again", cfg, 4'b0000, cfg_from, cfg_list);
      wait_launch(cfg_from[$] + 1);
      wait_cycles(1200);
      wait_traces(arm_trace + cfg_from[$] + 1, 20_000);

      // Check the gate width and trace header of every launch against the set in force
      for (int unsigned k = 0; arm_launch + k < env.launch_pin.pulses.size(); k++) begin
        longint width = env.launch_pin.pulses[arm_launch + k].fall - env.launch_pin.rises[arm_launch + k];
        jd_pulse_cfg now = cfg_in_force(k, cfg_from, cfg_list);
        jd_trace tr = trace_of(k);
        check(width == longint'(now.gate_width()),
              $sformatf("launch %0d: gate %0d bins, expected %0d for CHIRP_BINS %0d", k, width, now.gate_width(),
                        now.chirp_bins));
        if (tr == null) begin
          check(k + 1 >= env.launch_pin.pulses.size() - arm_launch, $sformatf("trace %0d missing", k));
          continue;
        end
        check(tr.chirp == now.header_chirp() && tr.win_offset == now.win_offset,
              $sformatf("trace %0d: chirp header fields 0x%06h offset %0d, expected 0x%06h offset %0d", k, tr.chirp,
                        tr.win_offset, now.header_chirp(), now.win_offset));
      end
      reg_expect(RegCntWinOverlap, 32'h0);

      // Arm with a set that fails two checks, which ARM makes as APPLY does
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      bad = cfg.copy();
      bad.comp_shift = 9;
      bad.win_offset = 4263;
      write_shadow(bad);
      reg_write(RegIrqStatus, 32'hFFFF_FFFF);
      reg_write(RegCmd, 32'h1 << CmdArm);
      wait_cycles(30);
      reg_read(RegApplyStatus, status);
      check(status[9:8] == 2'b10 && status[15:12] == (Window | Field),
            $sformatf("ARM with COMP_SHIFT 9 and a window too long: APPLY_STATUS 0x%08h, expected refused for both",
                      status));
      reg_expect(RegIrqStatus, 32'h1 << IrqArmRefused, 32'h1 << IrqArmRefused);
      reg_expect(RegStatus, 32'h0, 32'h1 << StatusArmed);
      drain();
    endtask

    // STATUS.IDLE and LAUNCH_MODE in the cycles where the drain of idle units ends, A + 514 after ENABLE is
    // cleared in access cycle A
    task idle_edge_checks();
      logic [31:0] data;
      bit first_err, second_err, err;
      longint a;

      // Read STATUS in A + 513, still busy, and in A + 514
      reg_write(RegCtrl, 32'h1);
      @(negedge bus.clk);
      a = longint'(env.cycle) + 3;
      write_at(RegCtrl, 32'h0, a - 1, err);
      apb_at(0, RegStatus, 32'h0, a + 513, data, err);
      check(!data[StatusIdle], "STATUS.IDLE read 1 in A + 513 after ENABLE was cleared in A");
      reg_write(RegCtrl, 32'h1);
      @(negedge bus.clk);
      a = longint'(env.cycle) + 3;
      write_at(RegCtrl, 32'h0, a - 1, err);
      apb_at(0, RegStatus, 32'h0, a + 514, data, err);
      check(data[StatusIdle], "STATUS.IDLE read 0 in A + 514 after ENABLE was cleared in A");
      $display("[%0d] STATUS.IDLE reads %0d in A + 514", env.cycle, data[StatusIdle]);

      // Write LAUNCH_MODE on both sides of that cycle
      reg_write(RegCtrl, 32'h1);
      @(negedge bus.clk);
      a = longint'(env.cycle) + 3;
      write_at(RegCtrl, 32'h0, a - 1, err);
      write_pair(RegLaunchMode, 32'h0, RegLaunchMode, 32'h0, a + 512, first_err, second_err);
      check(first_err, "LAUNCH_MODE write set up in A + 512, before STATUS.IDLE, was taken");
      check(!second_err, "LAUNCH_MODE write set up in A + 514, with STATUS.IDLE 1, was refused");
      $display("[%0d] LAUNCH_MODE write set up in A + 512 %s, in A + 514 %s", env.cycle,
               first_err ? "refused" : "taken", second_err ? "refused" : "taken");
    endtask

    // Register rules of the feature
    task test_chirp_regs();
      jd_pulse_cfg cfg = base_cfg();
      bit idle_edge = $test$plusargs("idle_edge");
      logic [31:0] data;
      bit first_err, second_err, err;
      longint a;
      logic [11:0] rw_regs[9] = '{RegChirpF0, RegChirpRate, RegChirpBins, RegDacAmp, RegCompBins, RegCompSet,
                                  RegCompShift, RegLaunchMode, RegDacLatency};
      logic [31:0] masks[9] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h3FF, 32'h1FFF, 32'h3FF, 32'h1, 32'h1F, 32'h1, 32'h3F};
      logic [31:0] resets[9] = '{32'h0, 32'h0, 32'd64, 32'd4096, 32'd64, 32'h0, 32'd16, 32'h0, 32'h0};
      cfg.period_ns = 10000;
      reset_block(8);

      // Read the version and the reset values
      reg_expect(RegVersion, 32'h0001_0001);
      foreach (rw_regs[i]) reg_expect(rw_regs[i], resets[i]);
      reg_expect(RegHAddr, 32'h0);
      reg_expect(RegHDataI, 32'h0);
      reg_expect(RegHDataQ, 32'h0);
      reg_expect(RegCntCompSat, 32'h0);
      reg_write(RegIrqEnable, 32'h1 << IrqCompSat);
      reg_expect(RegIrqEnable, 32'h1 << IrqCompSat);
      reg_write(RegIrqEnable, 32'h0);
      reg_expect(RegStatus, 32'h1, 32'h0000_F001);
      $display("[%0d] VERSION and reset values of the new registers checked", env.cycle);

      // Write ones to find the field widths
      foreach (rw_regs[i]) begin
        reg_write(rw_regs[i], 32'hFFFF_FFFF);
        reg_expect(rw_regs[i], masks[i]);
        reg_write(rw_regs[i], resets[i]);
      end
      reg_write(RegHAddr, 32'hFFFF_FFFF);
      reg_expect(RegHAddr, 32'h7FF);

      // Stage H_DATA_I and read H_DATA_Q as 0
      reg_write(RegHDataI, 32'h0002_1234);
      reg_expect(RegHDataI, 32'h0002_1234);
      reg_write(RegHDataI, 32'hFFFF_FFFF);
      reg_expect(RegHDataI, 32'h0003_FFFF);
      reg_write(RegHDataQ, 32'h0001_5555);
      reg_expect(RegHDataQ, 32'h0);
      reg_expect(RegHAddr, 32'h400);

      // Count H_ADDR to the end of each set, where it wraps
      reg_write(RegHAddr, 32'h3FE);
      reg_write(RegHDataQ, 32'h0);
      reg_expect(RegHAddr, 32'h3FF);
      reg_write(RegHDataQ, 32'h0);
      reg_expect(RegHAddr, 32'h000);
      reg_write(RegHAddr, 32'h7FF);
      reg_write(RegHDataQ, 32'h0);
      reg_expect(RegHAddr, 32'h400);
      $display("[%0d] H_DATA_I, H_DATA_Q and the H_ADDR increment and wrap checked", env.cycle);

      // Write LAUNCH_MODE while ENABLE is 1, and while STATUS.IDLE is 0 after ENABLE is cleared in A
      reg_write(RegCtrl, 32'h1);
      reg_write(RegLaunchMode, 32'h1, 1);
      reg_expect(RegLaunchMode, 32'h0);
      reg_expect(RegStatus, 32'h0, 32'h1 << StatusLaunchMode);
      @(negedge bus.clk);
      a = longint'(env.cycle) + 3;
      write_pair(RegCtrl, 32'h0, RegLaunchMode, 32'h1, a - 1, first_err, second_err);
      check(!first_err && second_err, "LAUNCH_MODE write set up in A + 1 was taken");
      write_at(RegLaunchMode, 32'h1, a + 507, err);
      check(err, "LAUNCH_MODE write set up in A + 507, before STATUS.IDLE, was taken");
      apb_at(0, RegStatus, 32'h0, a + 511, data, err);
      check(!data[StatusIdle], "STATUS.IDLE read 1 in A + 511");
      reg_poll(RegStatus, 32'h1, 32'h1, 2000, "STATUS.IDLE after ENABLE was cleared");
      reg_write(RegLaunchMode, 32'h1);
      reg_expect(RegLaunchMode, 32'h1);
      reg_expect(RegStatus, 32'h1 | (32'h1 << StatusLaunchMode), 32'h1 | (32'h1 << StatusLaunchMode));
      $display("[%0d] LAUNCH_MODE refused with ENABLE 1 and in A + 1 and A + 507, taken once STATUS.IDLE read 1",
               env.cycle);
      if (idle_edge) begin
        idle_edge_checks();
        return;
      end

      // Write DAC_LATENCY while armed and while an ARM is in progress, with T0 so far ahead that nothing launches
      reg_write(RegCtrl, 32'h1);
      write_shadow(cfg);
      write_wave(cfg);
      reg_write(RegDacLatency, 32'd17);
      reg_write(RegT0SecLo, 32'h0);
      reg_write(RegT0SecHi, 32'h0);
      reg_write(RegT0Ns, 32'd500_000_000);
      @(negedge bus.clk);
      write_pair(RegCmd, 32'h1 << CmdArm, RegDacLatency, 32'd40, longint'(env.cycle) + 3, first_err, second_err);
      check(!first_err, "ARM refused");
      check(second_err, "DAC_LATENCY write right behind the ARM was taken");
      reg_expect(RegWriteRefusal, {4'h0, RegDacLatency, 13'h0, 3'b001});
      reg_poll(RegStatus, 32'h1 << StatusArmed, 32'h1 << StatusArmed, 200, "STATUS.ARMED");
      reg_write(RegDacLatency, 32'd41, 1);
      reg_expect(RegDacLatency, 32'd17);
      reg_expect(RegWriteRefusal, {4'h0, RegDacLatency, 13'h0, 3'b001});
      reg_read(RegStatus, data);
      check(data[StatusCompBusy+:2] == 2'b01 && data[StatusActiveCompSet] == 1'b0,
            $sformatf("STATUS 0x%08h while armed on set A, expected only set A busy", data));

      // Write set A, the next pulse's, and the free set B while APPLY is pending
      reg_write(RegHAddr, 32'h005);
      reg_write(RegHDataQ, 32'h0, 1);
      reg_expect(RegHAddr, 32'h005);
      reg_write(RegCmd, 32'h1 << CmdApply);
      reg_expect(RegStatus, 32'h1 << StatusApplyPending, 32'h1 << StatusApplyPending);
      reg_write(RegHAddr, 32'h405);
      reg_write(RegHDataQ, 32'h0, 1);
      reg_expect(RegHAddr, 32'h405);
      reg_write(RegChirpF0, 32'h1, 1);
      reg_write(RegCompSet, 32'h1, 1);

      // Arm again to consume the pending APPLY, after which set B takes writes
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      reg_write(RegCmd, 32'h1 << CmdArm);
      reg_poll(RegStatus, 32'h1 << StatusArmed, 32'h1 << StatusArmed, 200, "STATUS.ARMED");
      reg_expect(RegStatus, 32'h0, 32'h1 << StatusApplyPending);
      reg_write(RegHDataQ, 32'h0);
      reg_expect(RegHAddr, 32'h406);
      reg_write(RegHAddr, 32'h005);
      reg_write(RegHDataQ, 32'h0, 1);
      reg_expect(RegHAddr, 32'h005);
      $display("[%0d] H_DATA_Q refused on the next pulse's set and while APPLY is pending, taken on the free set",
               env.cycle);

      // Write DAC_LATENCY once disarmed, also with the servo loop on, and leave WRITE_REFUSAL alone
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      reg_write(RegServoCtrl, 32'h1);
      reg_write(RegDacLatency, 32'd63);
      reg_expect(RegDacLatency, 32'd63);
      reg_write(RegServoCtrl, 32'h0);
      reg_expect(RegWriteRefusal, {4'h0, RegDacLatency, 13'h0, 3'b001});

      // Arm and apply in gate mode with the chirp fields out of range
      drain();
      reg_write(RegLaunchMode, 32'h0);
      cfg.chirp_bins = 15;
      cfg.comp_shift = 9;
      cfg.chirp_f0 = 32'sh7000_0000;
      write_wave(cfg);
      reg_write(RegCtrl, 32'h1);
      reg_write(RegCmd, 32'h1 << CmdArm);
      wait_cycles(30);
      reg_read(RegApplyStatus, data);
      check(data[9:8] == 2'b01, $sformatf("gate-mode ARM with chirp fields out of range: APPLY_STATUS 0x%08h", data));
      reg_write(RegCmd, 32'h1 << CmdApply);
      reg_expect(RegStatus, 32'h1 << StatusApplyPending, 32'h1 << StatusApplyPending);
      reg_read(RegStatus, data);
      check(data[StatusCompBusy+:2] == 2'b01, $sformatf("gate mode: STATUS.COMP_BUSY %b, expected set A busy",
                                                        data[StatusCompBusy+:2]));
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      drain();
    endtask

    // DISARM or ENABLE cleared around a decided launch. The command written in access cycle a reaches the
    // scheduler in d = a + 1, a launch leaves only in d or d + 1, and a cancelled launch sends no DAC sample
    // from d + 3 on
    task test_chirp_disarm_cancel();
      jd_pulse_cfg cfg = base_cfg();
      int offsets[];
      int by_disarm_from;
      logic [31:0] launched_before, launched_after, index;
      cfg.period_ns = 10000;
      cfg.win_length = 256;
      cfg.trace_count = 0;
      cfg.chirp = 1;
      cfg.chirp_f0 = 32'sh0C00_0000;
      cfg.chirp_rate = -32'sh0200_0000;
      cfg.chirp_bins = 128;
      cfg.comp_bins = 16;

      // Take the offsets of d from the launch cycle where the cancel reaches samples or the launch itself, or
      // those on both sides of them
      if ($test$plusargs("cancel_edge")) begin
        offsets = '{-30, -3, -2, -30, -3, -2};
        by_disarm_from = 3;
      end else begin
        offsets = '{-60, -49, -48, -47, -1, 0, 1, -48, -1};
        by_disarm_from = 7;
      end
      wave_start(cfg, 0, 0, 5000);
      foreach (offsets[i]) begin
        dac_pulse_t pulses[$];
        dac_pulse_t pulse;
        longint first = longint'(env.cycle);
        longint pin0, pin1, c1, d;
        bit by_disarm = i >= by_disarm_from;
        bit leaves = offsets[i] >= -2;
        longint t0_sec, t0_ns;
        bit err;
        if (i > 0) enable_and_arm(5000, t0_sec, t0_ns);
        reg_read(RegCntLaunched, launched_before);
        wait_launch(0);
        pin0 = env.launch_pin.rises[arm_launch];
        check(pin0 == grid_pin(0, cfg), $sformatf("launch 0 at pin position %0d, the grid gives %0d", pin0,
                                                  grid_pin(0, cfg)));
        pin1 = grid_pin(1, cfg);
        c1 = launch_cycle_of(pin1);
        d = c1 + offsets[i];

        // Clear ENABLE or write DISARM with the access phase in cycle d, which is a in the specification
        if (by_disarm) write_at(RegCmd, 32'h1 << CmdDisarm, d - 1, err);
        else write_at(RegCtrl, 32'h0, d - 1, err);
        check(!err, "DISARM or CTRL write refused");
        wait_cycles(c1 - longint'(env.cycle) + 400);
        reg_read(RegCntLaunched, launched_after);
        reg_read(RegPulseIndexLo, index);
        check(launched_after - launched_before == (leaves ? 2 : 1),
              $sformatf("%s in cycle d = c_L %0d: CNT_LAUNCHED rose by %0d, expected %0d", by_disarm ? "DISARM" : "ENABLE cleared",
                        offsets[i], launched_after - launched_before, leaves ? 2 : 1));
        check(index == (leaves ? 1 : 0), $sformatf("PULSE_INDEX_LO %0d after the cancel, expected %0d", index,
                                                   leaves ? 1 : 0));
        check(env.launch_pin.rises.size() == arm_launch + (leaves ? 2 : 1),
              $sformatf("%0d gate edges since the arming, expected %0d", env.launch_pin.rises.size() - arm_launch,
                        leaves ? 2 : 1));
        if (leaves && env.launch_pin.rises.size() > arm_launch + 1) begin
          check(env.launch_pin.rises[arm_launch + 1] == pin1, "launch 1 off its grid position");
          check(env.launch_pin.pulses[arm_launch + 1].fall - pin1 == longint'(cfg.gate_width()),
                "launch 1 gate width");
        end

        // Model both waveforms, the second silent from a + 4 when it was cancelled
        pulse.wave = jd_dac_model::launch(cfg, pin0, dac_latency);
        pulse.stop_cycle = NeverStops;
        pulses.push_back(pulse);
        pulse.wave = jd_dac_model::launch(cfg, pin1, dac_latency);
        pulse.stop_cycle = leaves ? NeverStops : d + 4;
        pulses.push_back(pulse);
        check_dac(first, longint'(env.cycle) - 2, pulses,
                  $sformatf("%s in c_L %0d", by_disarm ? "DISARM" : "ENABLE cleared", offsets[i]));
        $display("[%0d] %s in cycle d = c_L %0d: launch expected to %s, %0d gate edges since the arming, %0d DAC samples matched, %0d dropped early",
                 env.cycle, by_disarm ? "DISARM" : "ENABLE cleared", offsets[i], leaves ? "leave" : "be cancelled",
                 env.launch_pin.rises.size() - arm_launch, dac_compared, dac_cut);
        if (by_disarm) reg_write(RegCtrl, 32'h0);
        reg_poll(RegStatus, 32'h1, 32'h1, 40_000, "STATUS.IDLE after the drain");
      end
    endtask

    task run_chirp_ctrl_test(string name, output bit found);
      found = 1;
      case (name)
        "dac_gate": test_dac_gate();
        "dac_chirp_lat": test_dac_chirp_lat();
        "chirp_drain": test_chirp_drain();
        "chirp_set_switch": test_chirp_set_switch();
        "chirp_apply_reject": test_chirp_apply_reject();
        "chirp_regs": test_chirp_regs();
        "chirp_disarm_cancel": test_chirp_disarm_cancel();
        default: found = 0;
      endcase
    endtask
