// Pulse compressor testbench environment and tests

class comp_env;
  virtual tb_compress_if vif;
  jd_bench_rng rng;
  comp_stats stats;
  jd_comp_model model;
  jd_comp_model plan;
  comp_coef coef;
  comp_scoreboard scoreboard;
  comp_driver driver;
  string test;
  string dump_dir;
  string known_issue;
  int seed;
  int comp_shift;
  int pulse_count;
  longint tick;
  longint max_cycles;
  launch_mode_e mode;
  int reset_at_pulse;
  int reset_at_bin;
  bit reset_done;

  function new(virtual tb_compress_if vif);
    this.vif = vif;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "sizes";
    if (!$value$plusargs("dump_dir=%s", dump_dir)) dump_dir = "";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("known_issue=%s", known_issue)) known_issue = "";
    if (!$value$plusargs("comp_shift=%d", comp_shift)) comp_shift = 31;
    rng = new(longint'(seed));
    stats = new();
    model = new();
    plan = new();
    coef = new(rng);
    scoreboard = new(vif, stats);
    driver = new(vif, rng, stats, model, scoreboard);
    driver.dump_dir = dump_dir;
    pulse_count = 0;
    mode = LAUNCH_CHIRP;
    reset_at_pulse = -1;
    reset_at_bin = -1;
    reset_done = 1'b0;
  endfunction

  // Queue a set of H, written before the next queued pulse starts
  function void load_set(int set, const ref int h_i[Length], const ref int h_q[Length]);
    for (int a = 0; a < Length; a++) begin
      comp_write w = new();
      w.set = set;
      w.addr = a;
      w.i_part = h_i[a];
      w.q_part = h_q[a];
      w.pulse_due = pulse_count;
      driver.writes.push_back(w);
      plan.write_h(set, a, h_i[a], h_q[a]);
    end
  endfunction

  function void load_reference(int set, string kind, int taps, int peak);
    int h_i[Length];
    int h_q[Length];
    real h_re[$];
    real h_im[$];
    coef.build(kind, taps, peak, h_i, h_q, h_re, h_im);
    load_set(set, h_i, h_q);
    $display("[%0d] set %0d queued: %s reference of %0d taps, largest H part %0d", tick, set, kind,
             taps, peak);
  endfunction

  function void show_set(int set, string kind, const ref int h_i[Length],
                         const ref int h_q[Length]);
    $display("[%0d] set %0d queued: %s, largest H part %0d", tick, set, kind, coef.largest_part(
             h_i, h_q));
  endfunction

  function comp_pulse new_pulse(string kind, int win_length, int comp_bins, int set);
    comp_pulse p = new();
    p.kind = kind;
    p.win_length = win_length;
    p.comp_bins = comp_bins;
    p.set = set;
    p.shift = -1;
    p.gap = 0;
    p.resize();
    return p;
  endfunction

  // Measure the largest and the RMS exact part at `shift`, with the H sets as queued
  function void plan_level(comp_pulse p, int shift, output real largest, output real rms);
    real x_re[$];
    real x_im[$];
    real y_re[$];
    real y_im[$];
    real power = 0.0;
    int count = 0;
    largest = 0.0;
    for (int channel = 0; channel < 2; channel++) begin
      x_re.delete();
      x_im.delete();
      for (int n = 0; n < p.inputs(); n++) begin
        x_re.push_back(real'(p.part[2*channel][n]));
        x_im.push_back(real'(p.part[2*channel+1][n]));
      end
      plan.correlate(p.set, shift, p.win_length, p.comp_bins, x_re, x_im, y_re, y_im);
      foreach (y_re[b]) begin
        if (y_re[b] > largest) largest = y_re[b];
        if (-y_re[b] > largest) largest = -y_re[b];
        if (y_im[b] > largest) largest = y_im[b];
        if (-y_im[b] > largest) largest = -y_im[b];
        power += y_re[b] ** 2 + y_im[b] ** 2;
        count += 2;
      end
    end
    rms = $sqrt(power / count);
  endfunction

  // Pick the shift that brings the largest exact part, or the RMS part, to `target` or below
  function void auto_shift(comp_pulse p, real target, bit rms);
    real largest;
    real level;
    int  shift = 16;
    plan_level(p, 0, largest, level);
    if (rms) largest = level;
    while (shift < 31 && largest / (2.0 ** shift) > target) shift++;
    p.shift = shift;
  endfunction

  function void add_pulse(comp_pulse p, real target = 12000.0, bit rms = 1'b0);
    p.index = pulse_count;
    p.ring_idx = ring_idx_t'(pulse_count % RingDepth);
    if (p.shift < 0) auto_shift(p, target, rms);
    driver.pulses.push_back(p);
    pulse_count++;
  endfunction

  // Stimulus fills
  function void fill_random(comp_pulse p, int amplitude);
    for (int n = 0; n < p.inputs(); n++) begin
      for (int k = 0; k < 4; k++) p.part[k][n] = rng.range(-amplitude, amplitude);
    end
  endfunction

  function void fill_corners(comp_pulse p, int amplitude);
    for (int n = 0; n < p.inputs(); n++) begin
      for (int k = 0; k < 4; k++) p.part[k][n] = rng.chance(50) ? amplitude : -amplitude;
    end
  endfunction

  // Scale the input down until the RMS output part at the pulse's shift is at most `target`
  function void fit_level(comp_pulse p, real target);
    real largest;
    real level;
    plan_level(p, p.shift, largest, level);
    if (level <= target) return;
    for (int k = 0; k < 4; k++) begin
      foreach (p.part[k][n]) p.part[k][n] = int'(real'(p.part[k][n]) * target / level);
    end
  endfunction

  function void fill_tones(comp_pulse p, int tones);
    real freq[$];
    real phase[$];
    real amplitude[$];
    real total = 0.0;
    for (int t = 0; t < tones; t++) begin
      case (rng.below(
          3
      ))
        0: freq.push_back(real'(rng.below(Length)) / real'(Length));
        1: freq.push_back(real'(rng.range(-3, 3)) / real'(Length));
        default: freq.push_back(rng.uniform() - 0.5);
      endcase
      phase.push_back(TwoPi * rng.uniform());
      amplitude.push_back(0.2 + rng.uniform());
      total += amplitude[t];
    end
    for (int n = 0; n < p.inputs(); n++) begin
      for (int channel = 0; channel < 2; channel++) begin
        real re = 0.0;
        real im = 0.0;
        for (int t = 0; t < tones; t++) begin
          real angle = TwoPi * freq[t] * real'(n) + phase[t] + real'(channel);
          re += amplitude[t] / total * 16383.0 * $cos(angle);
          im += amplitude[t] / total * 16383.0 * $sin(angle);
        end
        p.part[2*channel][n]   = int'(re);
        p.part[2*channel+1][n] = int'(im);
      end
    end
  endfunction

  // Point scatterers in X, each the reference's echo, and single-bin impulses in Y
  function void fill_scatterers(comp_pulse p, const ref real h_re[$], const ref real h_im[$],
                                input int first, input int spacing);
    real peak = 0.0;
    foreach (h_re[j]) begin
      if (h_re[j] > peak) peak = h_re[j];
      if (-h_re[j] > peak) peak = -h_re[j];
      if (h_im[j] > peak) peak = h_im[j];
      if (-h_im[j] > peak) peak = -h_im[j];
    end
    for (int n = first; n < p.win_length; n += spacing) begin
      real amplitude = (6000.0 + 10000.0 * rng.uniform()) / peak;
      real angle = TwoPi * rng.uniform();
      real ar = amplitude * $cos(angle);
      real ai = amplitude * $sin(angle);
      for (int j = 0; j < p.comp_bins; j++) begin
        p.part[0][n+j] = int'(ar * h_re[j] - ai * h_im[j]);
        p.part[1][n+j] = int'(ar * h_im[j] + ai * h_re[j]);
      end
      p.part[2][n] = rng.range(-16383, 16383);
      p.part[3][n] = rng.range(-16383, 16383);
      p.scatterers.push_back(n);
    end
  endfunction

  // Tests
  function void build();
    int h_i[Length];
    int h_q[Length];
    real h_re[$];
    real h_im[$];
    comp_pulse p;
    case (test)
      "impulse": begin
        coef.build("chirp", 16, 120000, h_i, h_q, h_re, h_im);
        load_set(0, h_i, h_q);
        for (int k = 0; k < 32; k++) begin
          p = new_pulse("scatterers", 2048, 16, 0);
          fill_scatterers(p, h_re, h_im, k, 32);
          add_pulse(p, 14000.0);
        end
      end
      "tones": begin
        load_reference(0, "random", 64, 131000);
        load_reference(1, "chirp", 512, 131071);
        for (int k = 0; k < 8; k++) begin
          p = new_pulse("tones", 1600, k % 2 ? 512 : 64, k % 2);
          fill_tones(p, 1 + k % 3);
          if (k < 4) add_pulse(p, 13000.0);
          else add_pulse(p, 12000.0, 1'b1);
        end
      end
      "fullscale": begin
        coef.full_range(h_i, h_q);
        load_set(0, h_i, h_q);
        load_reference(1, "random", 512, 131071);
        for (int k = 0; k < 8; k++) begin
          p = new_pulse("full scale", 1100, k % 2 ? 512 : 16 + rng.below(497), k % 2);
          if (rng.chance(50)) p.gap = rng.range(1, 400);
          fill_random(p, OutLimit);
          if (k < 4) add_pulse(p, 9000.0, 1'b1);
          else add_pulse(p, 14000.0);
        end
      end
      "sizes": begin
        load_reference(0, "random", 16, 120000);
        load_reference(1, "random", 512, 120000);
        for (int k = 0; k < 8; k++) begin
          int widths[4] = '{32, 544, 1600, 1025};
          p = new_pulse("sizes", widths[k/2], k % 2 ? 512 : 16, k % 2);
          fill_random(p, 4000 + rng.below(12384));
          foreach (p.ovr[n]) p.ovr[n] = rng.chance(2);
          if (rng.chance(50)) p.gap = rng.range(1, 400);
          add_pulse(p);
        end

        // Both ends of the shift range of the error bound
        p = new_pulse("shift 31", 600, 100, 0);
        fill_random(p, OutLimit);
        p.shift = 31;
        add_pulse(p);
        p = new_pulse("shift 16", 600, 16, 0);
        fill_random(p, 6);
        p.shift = 16;
        add_pulse(p);
      end
      "shift_end": begin
        // Set, corner input, level fitted, reference bins
        int plan_set[8] = '{0, 1, 0, 1, 1, 0, 0, 1};
        bit plan_corners[8] = '{0, 1, 1, 0, 1, 1, 1, 1};
        bit plan_fit[8] = '{0, 1, 1, 0, 1, 1, 0, 0};
        int plan_bins[8] = '{512, 16, 257, 512, 64, 16, 512, 200};
        if (comp_shift < 16 || comp_shift > 31) begin
          $display("TEST FAILED: COMP_SHIFT %0d outside the range of the error bound", comp_shift);
          $finish;
        end
        coef.full_range(h_i, h_q);
        load_set(0, h_i, h_q);
        show_set(0, "random over the full range", h_i, h_q);
        coef.full_range(h_i, h_q, 100);
        load_set(1, h_i, h_q);
        show_set(1, "every part at the limit", h_i, h_q);
        for (int k = 0; k < 8; k++) begin
          if (k == 6) begin
            coef.build("chirp", 512, HLimit, h_i, h_q, h_re, h_im);
            load_set(0, h_i, h_q);
            show_set(0, "chirp reference of 512 taps", h_i, h_q);
          end
          p = new_pulse($sformatf("shift %0d", comp_shift), 1600, plan_bins[k], plan_set[k]);
          p.shift = comp_shift;
          if (plan_corners[k]) fill_corners(p, OutLimit);
          else fill_random(p, OutLimit);
          if (plan_fit[k]) fit_level(p, 6000.0);
          add_pulse(p);
        end
      end
      "flags": begin
        int positions[$];
        load_reference(0, "random", 16, 120000);
        load_reference(1, "random", 512, 120000);
        for (int set = 0; set < 2; set++) begin
          int taps = set ? 512 : 16;
          int width = 1100;
          int heads[4] = '{1, 2, 16, 27};
          positions = '{
              0,
              1,
              taps - 1,
              taps,
              511,
              512,
              1023,
              1024,
              width - 1,
              width,
              width + taps - 2,
              rng.range(0, width + taps - 2)
          };
          foreach (positions[k]) begin
            p = new_pulse("overrange", width, taps, set);
            fill_random(p, 3000 + rng.below(8000));
            p.ovr[positions[k]] = 1'b1;
            add_pulse(p);
          end

          // Unsettled head bins are zero at the input, one of them overranged
          foreach (heads[k]) begin
            int head = heads[k];
            p = new_pulse("unsettled", width, taps, set);
            fill_random(p, 3000 + rng.below(8000));
            for (int n = 0; n < head; n++) begin
              p.unsettled[n] = 1'b1;
              for (int part = 0; part < 4; part++) p.part[part][n] = 0;
            end
            p.ovr[rng.range(0, head-1)]  = 1'b1;
            p.ovr[head+rng.range(0, 40)] = 1'b1;
            add_pulse(p);
          end
        end
      end
      "unsettled_any": begin
        load_reference(0, "random", 16, 120000);
        load_reference(1, "random", 512, 120000);
        for (int k = 0; k < 4; k++) begin
          int taps = k % 2 ? 512 : 16;
          int spots[3] = '{300 + k, 777 + k, 1099 + taps - 1};
          p = new_pulse("unsettled inside", 1100, taps, k % 2);
          fill_random(p, 8000);
          foreach (spots[m]) begin
            int n = spots[m];
            p.unsettled[n] = 1'b1;
            for (int part = 0; part < 4; part++) p.part[part][n] = 0;
          end
          add_pulse(p);
        end
      end
      "set_switch": begin
        load_reference(0, "random", 64, 131071);
        load_reference(1, "chirp", 64, 131071);
        p = new_pulse("set switch", 1600, 64, 0);
        fill_random(p, 12000);
        add_pulse(p);
        for (int k = 1; k < 7; k++) begin
          // Rewrite the set of the pulse two back, as soon as it is free
          if (k == 1) load_reference(1, "random", 64, 131071);
          else if (k % 2 == 0) load_reference(0, k % 4 == 0 ? "random" : "chirp", 128, 131071);
          else load_reference(1, "random", 256, 131071);
          p = new_pulse("set switch", 1600, k % 2 ? 64 : 128, k % 2);
          if (k >= 3) p.comp_bins = k % 2 ? 256 : 128;
          fill_random(p, 12000);
          add_pulse(p);
        end
      end
      "bypass": begin
        mode = LAUNCH_GATE;
        load_reference(1, "chirp", 32, 131071);
        load_reference(0, "random", 100, 131071);
        driver.hold_before = 0;
        for (int k = 0; k < 3; k++) begin
          p = new_pulse("after gate mode", k == 2 ? 544 : 32, k == 2 ? 512 : 32, (k + 1) % 2);
          if (k == 1) p.comp_bins = 100;
          fill_random(p, 9000);
          add_pulse(p);
        end
      end
      "reset": begin
        load_reference(0, "random", 64, 131071);
        load_reference(1, "random", 16, 131071);
        for (int k = 0; k < 2; k++) begin
          p = new_pulse("before reset", 1600, 64, 0);
          fill_random(p, 12000);
          add_pulse(p);
        end
        reset_at_pulse = 1;
        reset_at_bin = 700;

        // Right after reset a pulse starts and set 1 is rewritten
        p = new_pulse("first cycle after reset", 1600, 64, 0);
        fill_random(p, 12000);
        add_pulse(p);
        load_reference(1, "chirp", 300, 131071);
        p = new_pulse("after reset", 600, 300, 1);
        fill_random(p, 12000);
        add_pulse(p);

        // The H memory keeps its sets over a reset of the empty unit
        driver.hold_before = pulse_count;
        for (int k = 0; k < 2; k++) begin
          p = new_pulse("after idle reset", 600, k ? 64 : 300, 1 - k);
          fill_random(p, 12000);
          add_pulse(p);
        end
      end
      "longest": begin
        load_reference(0, "random", 512, 131071);
        load_reference(1, "chirp", 16, 131071);
        p = new_pulse("longest", MaxBins, 512, 0);
        fill_random(p, 10000);
        foreach (p.ovr[n]) p.ovr[n] = rng.chance(1);
        add_pulse(p);
        p = new_pulse("after the longest", 32, 16, 1);
        fill_random(p, 10000);
        add_pulse(p);
      end
      "random": begin
        load_reference(0, "random", rng.range(16, 512), 131071);
        load_reference(1, "chirp", rng.range(16, 512), 131071);
        for (int k = 0; k < 24; k++) begin
          int widths[8] = '{1, 2, 511, 512, 513, 1024, rng.range(3, 600), rng.range(600, 2600)};
          int set = rng.range(0, 1);
          if (rng.chance(25)) begin
            if (rng.chance(30)) begin
              coef.full_range(h_i, h_q);
              load_set(set, h_i, h_q);
            end else begin
              load_reference(set, rng.chance(50) ? "chirp" : "random", rng.range(16, 512),
                             rng.range(60000, 131071));
            end
          end
          p = new_pulse("random", widths[rng.below(8)], rng.range(16, 512), set);
          fill_random(p, rng.chance(30) ? OutLimit : rng.range(100, 12000));
          foreach (p.ovr[n]) p.ovr[n] = rng.chance(1);
          if (rng.chance(20)) begin
            int head = rng.range(1, 27);
            for (int n = 0; n < head && n < p.inputs(); n++) begin
              p.unsettled[n] = 1'b1;
              for (int part = 0; part < 4; part++) p.part[part][n] = 0;
            end
          end
          if (rng.chance(50)) p.gap = rng.range(1, 600);
          if (rng.chance(25)) add_pulse(p, 9000.0, 1'b1);
          else add_pulse(p, real'(rng.range(3000, 16000)));
        end
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $finish;
      end
    endcase
  endfunction

  task apply_reset(int cycles);
    vif.rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge vif.clk);
      tick++;
      scoreboard.step_reset(tick);
      driver.drive_idle();
    end
    vif.rst_n = 1'b1;
    driver.parity_tick = tick + 1;
  endtask

  // Export stimulus, expectations and outputs for the NumPy check
  function void open_dump();
    if (dump_dir == "") return;
    void'($system({"mkdir -p ", dump_dir}));
    scoreboard.fd_out = $fopen({dump_dir, "/output.txt"}, "w");
    if (scoreboard.fd_out == 0) stats.error(tick, {"cannot write ", dump_dir, "/output.txt"});
  endfunction

  function void close_dump();
    int fd;
    if (dump_dir == "") return;
    $fclose(scoreboard.fd_out);
    fd = $fopen({dump_dir, "/pulses.txt"}, "w");
    if (fd == 0) begin
      stats.error(tick, {"cannot write ", dump_dir, "/pulses.txt"});
      return;
    end
    $fdisplay(fd, "# index ring W C set shift t0 h_version abandoned scatterers...");
    foreach (driver.pulses[k]) begin
      comp_pulse p = driver.pulses[k];
      string line;
      if (!p.started) continue;
      line = $sformatf(
          "%0d %0d %0d %0d %0d %0d %0d %0d %0d",
          p.index,
          p.ring_idx,
          p.win_length,
          p.comp_bins,
          p.set,
          p.shift,
          p.t0,
          p.h_version,
          p.abandoned
      );
      foreach (p.scatterers[s]) line = {line, $sformatf(" %0d", p.scatterers[s])};
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
    fd = $fopen({dump_dir, "/input.txt"}, "w");
    $fdisplay(fd, "# pulse bin xi xq yi yq ovr unsettled");
    foreach (driver.pulses[k]) begin
      comp_pulse p = driver.pulses[k];
      if (!p.started) continue;
      for (int n = 0; n < p.inputs(); n++) begin
        $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d", p.index, n, p.part[0][n], p.part[1][n],
                  p.part[2][n], p.part[3][n], p.ovr[n], p.unsettled[n]);
      end
    end
    $fclose(fd);
    foreach (coef.built[k]) begin
      fd = $fopen($sformatf("%s/reference_%0d.txt", dump_dir, k), "w");
      $fwrite(fd, "%s", coef.built[k]);
      $fclose(fd);
    end
    fd = $fopen({dump_dir, "/model.txt"}, "w");
    $fdisplay(fd, "# pulse bin x_re x_im y_re y_im");
    foreach (driver.pulses[k]) begin
      comp_pulse p = driver.pulses[k];
      if (!p.started) continue;
      for (int b = 0; b < p.win_length; b++) begin
        $fdisplay(fd, "%0d %0d %.17e %.17e %.17e %.17e", p.index, b, p.exact[0][b], p.exact[1][b],
                  p.exact[2][b], p.exact[3][b]);
      end
    end
    $fclose(fd);
  endfunction

  task cycle();
    @(negedge vif.clk);
    tick++;
    if (mode == LAUNCH_GATE) begin
      driver.step(tick);
      #1;
      scoreboard.step_bypass(tick);
    end else begin
      scoreboard.step(tick);
      driver.step(tick);
    end
    if (tick % 50000 == 0) begin
      $display(
          "[%0d] %0d pulses started, %0d bins checked, %0d H writes, %0d errors, worst %.4f LSB",
          tick, driver.next_pulse, stats.bin_count, stats.writes, stats.errors, stats.worst);
    end
    if (tick > max_cycles) begin
      $display("TEST FAILED: watchdog at tick %0d with %0d errors", tick, stats.errors);
      $finish;
    end
  endtask

  // Reset in the middle of a pulse and while the unit is empty
  task reset_hooks();
    if (reset_at_pulse >= 0 && !reset_done && driver.current != null
        && driver.current.index == reset_at_pulse && driver.current.driven == reset_at_bin) begin
      $display("[%0d] reset at input bin %0d of pulse %0d with %0d pulses in flight", tick,
               reset_at_bin, reset_at_pulse, scoreboard.flight.size());
      driver.abandon();
      scoreboard.flush();
      stats.resets++;
      apply_reset(4);
      reset_done = 1'b1;
    end
    if (driver.hold_before >= 0 && driver.next_pulse == driver.hold_before && driver.current == null
        && scoreboard.flight.size() == 0 && driver.writes.size() == 0) begin
      repeat (20) cycle();
      $display("[%0d] reset with the unit empty", tick);
      driver.abandon();
      scoreboard.flush();
      stats.resets++;
      apply_reset(3);
      driver.hold_before = -1;
    end
  endtask

  task run_until_done();
    while (!driver.done() || scoreboard.flight.size() > 0) begin
      cycle();
      reset_hooks();
    end
    repeat (8) cycle();
  endtask

  task run_cycles(int cycles);
    repeat (cycles) cycle();
  endtask

  // Gate mode, then chirp mode, then gate mode again
  task run_bypass();
    $display("[%0d] gate mode with traffic and H writes", tick);
    driver.gate_traffic = 1'b1;
    while (driver.writes.size() > 0) cycle();
    run_cycles(1000);
    driver.gate_traffic = 1'b0;
    run_cycles(20);
    $display("[%0d] chirp mode", tick);
    mode = LAUNCH_CHIRP;
    vif.launch_regs.launch_mode = LAUNCH_CHIRP;
    run_cycles(200);
    driver.hold_before = -1;
    run_until_done();
    while (vif.idle !== 1'b1) cycle();
    $display("[%0d] gate mode again", tick);
    mode = LAUNCH_GATE;
    vif.launch_regs.launch_mode = LAUNCH_GATE;
    run_cycles(20);
    driver.gate_traffic = 1'b1;
    run_cycles(2000);
    driver.gate_traffic = 1'b0;
    run_cycles(4);
  endtask

  task run();
    build();
    $display("[0] test %s, seed %0d, %0d pulses, %0d H writes", test, seed, pulse_count,
             driver.writes.size());
    vif.launch_regs = '0;
    vif.launch_regs.launch_mode = mode;
    vif.ring = ring_t'('0);
    driver.drive_idle();
    tick = 0;
    open_dump();

    // Hold reset over two edges before checking, because the time-0 order is free
    vif.rst_n = 1'b0;
    repeat (2) @(posedge vif.clk);
    apply_reset(5);

    if (test == "bypass") run_bypass();
    else run_until_done();
    close_dump();
    report();
  endtask

  function void require(bit condition, string what);
    if (!condition) stats.error(tick, {"case not reached: ", what});
  endfunction

  function void report();
    int positions = 0;
    int valued = stats.parts - 4 * stats.zeroed;
    foreach (stats.positions[m]) positions += stats.positions[m];
    $display(
        "[%0d] %0d pulses, %0d bins, %0d parts checked, %0d clamped, %0d at the clamp edge, %0d zeroed",
        tick, stats.pulses_done, stats.bin_count, stats.parts, stats.clamped, stats.edge_parts,
        stats.zeroed);
    $display(
        "[%0d] %0d bins with ovr, %0d with sat_bin, %0d peaks, %0d block positions, %0d H writes (%0d into a set in flight)",
        tick, stats.ovr_bins, stats.sat_bins, stats.peaks, positions, stats.writes,
        stats.late_writes);
    if (stats.busy_fall_max >= stats.busy_fall_min) begin
      $display("[%0d] comp_busy_o fell %0d to %0d cycles after the last input bin", tick,
               stats.busy_fall_min, stats.busy_fall_max);
    end
    $display("[%0d] worst error %.4f LSB (bound %.4f) at %s, exact %.4f", tick, stats.worst,
             OutputBound, stats.worst_where, stats.worst_value);
    $display(
        "[%0d] of %0d parts in bins not zeroed, %0d unclamped and away from zero (%.1f %%), %.1f %% clamped or at the clamp edge, largest unclamped exact %.1f",
        tick, valued, stats.active, 100.0 * stats.active / (valued > 0 ? valued : 1),
        100.0 * (stats.clamped + stats.edge_parts) / (valued > 0 ? valued : 1), stats.largest_free);
    require(stats.bin_count > 0, "no bin checked");
    require(stats.pulses_done == driver.next_pulse - stats.abandoned,
            "every started pulse left whole");
    if (test == "impulse") begin
      require(positions == Length, "every input position of a block");
      require(stats.peaks >= 1024, "a peak at every position");
    end
    if (test == "set_switch") begin
      require(stats.late_writes > 0, "a write to a set whose last pulse is still leaving");
    end
    if (test == "reset") begin
      require(stats.resets == 2, "reset in mid-block and reset of the empty unit");
      require(stats.starts_after_reset > 0 && stats.writes_after_reset > 0,
              "a bin 0 and an H write in the first cycle after reset");
    end
    if (test == "bypass") require(stats.bypass_bins > 1000, "gate-mode bins passed");
    if (test == "flags")
      require(stats.zeroed > 0 && stats.ovr_bins > 0, "zeroed and overranged bins");
    if (test == "shift_end") begin
      require(2 * stats.active > valued, "most parts unclamped and away from zero");
    end
    if (test == "fullscale" || test == "tones") begin
      require(stats.clamped > 0, "clamped parts");
      require(stats.sat_bins > 0, "sat_bin events");
    end
    foreach (stats.kinds[kind])
    $display("[%0d] %0d errors of kind %s", tick, stats.kinds[kind], kind);

    // A run listed as a known issue still fails hard on any other kind of error
    if (known_issue != "" && stats.errors > (stats.kinds.exists(
            known_issue
        ) ? stats.kinds[known_issue] : 0)) begin
      $display("%%Error: errors besides the known issue (%s)", known_issue);
    end
    if (stats.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", stats.errors);
    end
  endfunction
endclass
