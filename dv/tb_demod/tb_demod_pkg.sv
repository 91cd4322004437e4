// Phase demodulator testbench classes

package tb_demod_pkg;

  import jd_pkg::*;

  `include "jd_bench_rng.svh"

  // Cycles from a dc_i beat to its record request and to its dm_o beat
  localparam int unsigned RequestLatency = 1;
  localparam int unsigned OutputLatency = 40;

  // Ring entries stay stable this long after the sop beat that uses them
  localparam int unsigned RingHoldCycles = OutputLatency + 4;

  // Step error bound in radians. It is the sum of the residual after 16
  // micro-rotations, atan(2^-15) = 3.05e-5, the 18-bit normalized input,
  // sqrt(2) * 2^-17 = 1.08e-5, truncation in the datapath with 4 guard bits,
  // 16 * sqrt(2) * 1.647 / (1.647 * 2^21) = 1.08e-5, the 22-bit angle table,
  // 16 * 0.5 * 2pi / 2^22 = 1.20e-5, and rounding to 16 bits, pi / 2^16 = 4.79e-5.
  localparam real StepBound = 1.12e-4;

  // Relative magnitude bound. It is the sum of the truncation of mag to 16
  // bits, 2^-15 = 3.05e-5, the normalized input, 1.08e-5, the datapath,
  // 1.08e-5, the 16-bit inverse gain, 1.8e-6, and its truncated products, 1e-6.
  localparam real MagBound = 6.0e-5;

  localparam real TwoPi = 6.283185307179586;
  localparam int unsigned Watchdog = 2_000_000;

  // One bin as driven, with its record and the pulse's settings
  class demod_stim;
    int pulse;
    int bin;
    bit sop;
    bit eop;
    ring_idx_t ring_idx;
    tag_t tag;
    logic [31:0] thresh;
    int cur[4];
    int prev[4];
    bit ovr;
    rec_status_e status;
    record_t record;
    longint drive_tick;
    string kind;

    function dc_bin_t dc_beat();
      dc_bin_t beat;
      beat.hdr.valid = 1'b1;
      beat.hdr.sop = sop;
      beat.hdr.eop = eop;
      beat.hdr.ring_idx = ring_idx;
      beat.hdr.bin = bin_t'(bin);
      beat.ovr = ovr;
      beat.x.i = iq_t'(cur[0]);
      beat.x.q = iq_t'(cur[1]);
      beat.y.i = iq_t'(cur[2]);
      beat.y.q = iq_t'(cur[3]);
      return beat;
    endfunction

    function rec_rsp_t response();
      rec_rsp_t rsp;
      rsp.valid = 1'b1;
      rsp.status = status;
      rsp.record = record;
      rsp.record.prev_x.i = iq_t'(prev[0]);
      rsp.record.prev_x.q = iq_t'(prev[1]);
      rsp.record.prev_y.i = iq_t'(prev[2]);
      rsp.record.prev_y.q = iq_t'(prev[3]);
      return rsp;
    endfunction
  endclass

  // One pulse: ring settings and its bins
  class demod_pulse;
    int index;
    ring_idx_t ring_idx;
    logic [SeqWidth-1:0] seq;
    logic [31:0] thresh;
    int gap;
    demod_stim stims[$];
  endclass

  // Category counts, so a run shows which cases it reached
  class demod_stats;
    int  checked;
    int  hit;
    int  faded;
    int  zero;
    int  axis_pi;
    int  axis_zero;
    int  near_pi;
    int  wrapped;
    int  at_threshold;
    int  not_hit[int];
    int  errors;
    real step_sq;
    real step_peak;
    int  step_count;
    real mag_peak;
  endclass

  // Reference model in real arithmetic, written from the numeric rules
  class demod_model;
    demod_stats stats;

    function new(demod_stats stats);
      this.stats = stats;
    endfunction

    function void fail(demod_stim s, string what);
      stats.errors++;
      if (stats.errors <= 20) begin
        $display("ERROR pulse %0d bin %0d (%s): %s", s.pulse, s.bin, s.kind, what);
      end
    endfunction

    function real wrap(real angle);
      real a = angle;
      while (a > TwoPi / 2) a -= TwoPi;
      while (a <= -TwoPi / 2) a += TwoPi;
      return a;
    endfunction

    function void check(demod_stim s, demod_bin_t dm, demod_events_t ev);
      longint re;
      longint im;
      real abs_z;
      real step_rad;
      real error;
      real level;
      int mag_exp;
      bit hit;
      bit expect_fade;
      bit fade_known;
      logic [PhaseWidth-1:0] phase_expected;
      logic [PhaseWidth-1:0] step_extended;

      stats.checked++;

      // Header, status and sideband
      if (dm.hdr.sop !== s.sop || dm.hdr.eop !== s.eop || dm.hdr.ring_idx !== s.ring_idx
          || dm.hdr.bin !== bin_t'(s.bin)) begin
        fail(s, $sformatf(
             "header sop %0b eop %0b ring %0d bin %0d",
             dm.hdr.sop,
             dm.hdr.eop,
             dm.hdr.ring_idx,
             dm.hdr.bin
             ));
      end
      if (dm.ovr !== s.ovr) fail(s, "ovr not passed on");
      if (dm.status !== s.status)
        fail(s, $sformatf("status %0d, expected %0d", dm.status, s.status));

      // Record fields common to every status
      if (dm.record.prev_x.i !== iq_t'(s.cur[0]) || dm.record.prev_x.q !== iq_t'(s.cur[1])
          || dm.record.prev_y.i !== iq_t'(s.cur[2]) || dm.record.prev_y.q !== iq_t'(s.cur[3]))
      begin
        fail(s, "record samples are not the current samples");
      end
      if (dm.record.tag !== s.tag)
        fail(s, $sformatf("record tag %0d, expected %0d", dm.record.tag, s.tag));
      if (dm.record.phase !== dm.phase) fail(s, "record phase differs from dm phase");

      hit = (s.status == REC_HIT);

      // Reinitialized bins
      if (!hit) begin
        stats.not_hit[int'(s.status)]++;
        if (dm.step !== '0 || dm.phase !== '0 || dm.faded !== 1'b0 || dm.mag !== '0
            || dm.mag_exp !== '0) begin
          fail(s, "reinitialized bin has a non-zero step, phase, fade or magnitude");
        end
        if (dm.record.hp !== '0 || dm.record.reinit !== 1'b1 || dm.record.faded !== 1'b0) begin
          fail(s, "reinitialized record has wrong hp or flags");
        end
        if (ev.fade !== 1'b0) fail(s, "fade event on a reinitialized bin");
        return;
      end

      stats.hit++;
      re = longint'(s.cur[0]) * s.prev[0] + longint'(s.cur[1]) * s.prev[1]
          + longint'(s.cur[2]) * s.prev[2] + longint'(s.cur[3]) * s.prev[3];
      im = longint'(s.cur[1]) * s.prev[0] - longint'(s.cur[0]) * s.prev[1]
          + longint'(s.cur[3]) * s.prev[2] - longint'(s.cur[2]) * s.prev[3];
      abs_z = $sqrt(real'(re) * real'(re) + real'(im) * real'(im));

      if (dm.record.hp !== s.record.hp) fail(s, "hp not passed on");
      if (dm.record.reinit !== 1'b0) fail(s, "reinit flag on a HIT bin");
      if (dm.record.faded !== dm.faded) fail(s, "record faded flag differs from dm");
      if (ev.fade !== dm.faded) fail(s, "fade event does not match the faded flag");

      // Magnitude and fade decision
      if (re == 0 && im == 0) begin
        stats.zero++;
        if (dm.mag !== '0 || dm.mag_exp !== '0) fail(s, "z = 0 gives a non-zero magnitude");
        if (dm.faded !== 1'b1) fail(s, "z = 0 is not faded");
      end else begin
        mag_exp = $signed(dm.mag_exp);
        level   = real'(dm.mag) * (2.0 ** mag_exp);
        if (dm.mag[MagWidth-1] !== 1'b1) fail(s, $sformatf("mag 0x%h not normalized", dm.mag));
        error = level / abs_z - 1.0;
        if (error < 0) error = -error;
        if (error > stats.mag_peak) stats.mag_peak = error;
        if (error > MagBound) begin
          fail(s, $sformatf(
               "magnitude %0d * 2^%0d against |z| %f, relative error %e",
               dm.mag,
               mag_exp,
               abs_z,
               error
               ));
        end
        if (dm.faded !== (level < real'(s.thresh))) begin
          fail(s, $sformatf("faded %0b but mag * 2^exp %f, threshold %0d", dm.faded, level, s.thresh
               ));
        end
        fade_known  = 1'b1;
        expect_fade = 1'b0;
        if (abs_z * (1.0 + MagBound) < real'(s.thresh)) begin
          expect_fade = 1'b1;
        end else if (abs_z * (1.0 - MagBound) < real'(s.thresh)) begin
          fade_known = 1'b0;
          stats.at_threshold++;
        end
        if (fade_known && dm.faded !== expect_fade) begin
          fail(s, $sformatf("faded %0b, |z| %f against threshold %0d", dm.faded, abs_z, s.thresh));
        end
      end

      // Step and phase
      if (dm.faded === 1'b1) begin
        stats.faded++;
        if (dm.step !== '0) fail(s, "faded bin with a non-zero step");
        if (dm.phase !== s.record.phase) fail(s, "faded bin did not hold its phase");
        return;
      end

      step_rad = real'(dm.step) * TwoPi / 65536.0;
      error = wrap(step_rad - $atan2(real'(im), real'(re)));
      stats.step_sq += error * error;
      stats.step_count++;
      if (error < 0) error = -error;
      if (error > stats.step_peak) stats.step_peak = error;
      if (error > StepBound) begin
        fail(s, $sformatf(
             "step %0d against atan2 %f rad, error %e rad",
             dm.step,
             $atan2(
                 real'(im), real'(re)
             ),
             error
             ));
      end

      if (im == 0 && re < 0) begin
        stats.axis_pi++;
        if (dm.step !== 16'sh8000) fail(s, $sformatf("step of exactly pi gives 0x%h", dm.step));
      end else if (im == 0) begin
        stats.axis_zero++;
        if (dm.step !== '0) fail(s, $sformatf("real positive z gives step 0x%h", dm.step));
      end else if (re < 0 && (im < 0 ? -im : im) * 16 < -re) begin
        stats.near_pi++;
      end

      step_extended  = PhaseWidth'(longint'(dm.step));
      phase_expected = s.record.phase + step_extended;
      if (dm.step > 0 && phase_expected < s.record.phase
          || dm.step < 0 && phase_expected > s.record.phase) begin
        stats.wrapped++;
      end
      if (dm.phase !== phase_expected) begin
        fail(s, $sformatf("phase 0x%h, expected 0x%h + %0d", dm.phase, s.record.phase, dm.step));
      end
    endfunction
  endclass

  // Stimulus: random pulses and directed corners
  class demod_gen;
    jd_bench_rng rng;
    int pulse_count;
    int ring_start;
    logic [SeqWidth-1:0] seq;

    function new(jd_bench_rng rng);
      this.rng = rng;
      pulse_count = 0;
      ring_start = rng.range(0, 3);
      seq = SeqWidth'(rng.next64());
    endfunction

    function int sample (int amplitude);
      return rng.range(-amplitude, amplitude);
    endfunction

    function demod_pulse new_pulse(logic [31:0] thresh);
      demod_pulse p = new();
      p.index = pulse_count;
      p.ring_idx = ring_idx_t'(ring_start + pulse_count);
      p.seq = seq;
      p.thresh = thresh;
      p.gap = rng.chance(30) ? rng.range(0, 60) : rng.range(0, 6);
      pulse_count++;
      seq++;
      return p;
    endfunction

    function demod_stim new_bin(demod_pulse p, string kind);
      demod_stim s = new();
      s.pulse = p.index;
      s.bin = p.stims.size();
      s.ring_idx = p.ring_idx;
      s.tag = p.seq[TagWidth-1:0];
      s.thresh = p.thresh;
      s.ovr = rng.chance(5);
      s.status = REC_HIT;
      s.kind = kind;
      s.record = rng.noise() [$bits(record_t)-1:0];
      s.record.tag = tag_t'(p.seq - 1'b1);
      p.stims.push_back(s);
      return s;
    endfunction

    function void close(demod_pulse p);
      foreach (p.stims[i]) begin
        p.stims[i].sop = (i == 0);
        p.stims[i].eop = (i == p.stims.size() - 1);
      end
    endfunction

    // Draw a non-HIT status the way the streamer reports it
    function rec_status_e bad_status();
      case (rng.below(
          4
      ))
        0: return REC_LATE;
        1: return REC_SKIPPED;
        2: return REC_STALE;
        default: return REC_RERR;
      endcase
    endfunction

    function void random_samples(demod_stim s);
      int amplitude = 16383 >> rng.range(0, 12);
      int prev_amplitude = 16383 >> rng.range(0, 12);
      foreach (s.cur[k]) s.cur[k] = sample (amplitude);
      foreach (s.prev[k]) s.prev[k] = sample (prev_amplitude);
      if (rng.chance(5)) foreach (s.cur[k]) s.cur[k] = rng.chance(50) ? -16384 : 16383;
      if (rng.chance(5)) foreach (s.prev[k]) s.prev[k] = rng.chance(50) ? -16384 : 16383;
    endfunction

    function logic [31:0] random_thresh();
      case (rng.below(
          8
      ))
        0, 1, 2: return '0;
        3, 4: return 32'(rng.below(1 << rng.range(0, 30)));
        5: return 32'(1) << rng.range(0, 31);
        6: return rng.chance(50) ? 32'hFFFF_FFFF : 32'(rng.below(1 << 16));
        default: return 32'(rng.below(1 << 20));
      endcase
    endfunction

    function demod_pulse random_pulse();
      demod_pulse p = new_pulse(random_thresh());
      int length = rng.chance(20) ? rng.range(100, 400) : rng.range(1, 40);
      bit reinit = rng.chance(8);
      repeat (length) begin
        demod_stim s = new_bin(p, "random");
        random_samples(s);
        if (reinit) begin
          s.status = REC_REINIT;
        end else if (rng.chance(12)) begin
          s.status = bad_status();
          s.record.tag = tag_t'(rng.next64());
        end
        if (rng.chance(5)) s.record.phase = 32'hFFFF_FFFF - 32'(rng.below(40000));
        if (rng.chance(5)) s.record.phase = 32'(rng.below(40000));
      end
      close(p);
      return p;
    endfunction

    // Set the samples so that z equals (re, im) exactly
    function void set_z(demod_stim s, int re, int im, int scale);
      s.prev = '{scale, 0, 0, 0};
      s.cur  = '{re, im, 0, 0};
      if (rng.chance(50)) begin
        s.prev = '{0, 0, scale, 0};
        s.cur  = '{0, 0, re, im};
      end
    endfunction

    // Set opposite samples, a step of exactly pi in both polarizations
    function void set_opposite(demod_stim s, int amplitude);
      foreach (s.prev[k]) s.prev[k] = sample (amplitude);
      foreach (s.cur[k]) s.cur[k] = -s.prev[k];
    endfunction

    function void corner_pulses(ref demod_pulse pulses[$]);
      demod_pulse p;
      demod_stim s;
      int magnitude;
      real factors[7] = '{-1.0e-3, -1.0e-4, -2.0e-5, 0.0, 2.0e-5, 1.0e-4, 1.0e-3};

      // Steps of exactly +pi and -pi, and steps next to them
      p = new_pulse('0);
      for (int k = 0; k < 24; k++) begin
        s = new_bin(p, "pi");
        set_opposite(s, k < 4 ? 16383 : 16383 >> rng.range(0, 13));
      end
      s = new_bin(p, "pi full scale");
      s.prev = '{-16384, -16384, -16384, -16384};
      s.cur = '{16383, 16383, 16383, 16383};
      s = new_bin(p, "near pi full scale");
      s.prev = '{16383, -16384, 1, 0};
      s.cur = '{-16383, 16384 - 1, -1, 0};
      for (int d = -3; d <= 3; d++) begin
        s = new_bin(p, "near pi");
        s.prev = '{16383, 0, 1, 0};
        s.cur = '{-16383, 0, 0, d};
        s = new_bin(p, "near pi");
        s.prev = '{3, 0, 1, 0};
        s.cur = '{-2, 0, 0, d};
        s = new_bin(p, "near zero");
        s.prev = '{16383, 0, 1, 0};
        s.cur = '{16383, 0, 0, d};
      end
      s = new_bin(p, "pi small");
      set_z(s, -1, 0, 1);
      s = new_bin(p, "quadrature");
      set_z(s, 0, 1, 1);
      s = new_bin(p, "quadrature");
      set_z(s, 0, -16384, 16383);
      close(p);
      pulses.push_back(p);

      // Bins faded to zero, with a threshold of 0
      p = new_pulse('0);
      s = new_bin(p, "zero both");
      s.cur = '{0, 0, 0, 0};
      s = new_bin(p, "zero previous");
      s.prev = '{0, 0, 0, 0};
      s.cur = '{100, -200, 300, -400};
      s = new_bin(p, "zero both records");
      s.prev = '{0, 0, 0, 0};
      s.cur = '{0, 0, 0, 0};
      s = new_bin(p, "cancelled");
      s.prev = '{1000, 0, 1000, 0};
      s.cur = '{500, 700, -500, -700};
      s = new_bin(p, "cancelled");
      s.prev = '{16383, -16384, -16384, 16383};
      s.cur = '{-16384, 16383, -16384, 16383};
      s = new_bin(p, "smallest");
      set_z(s, 1, 0, 1);
      s = new_bin(p, "smallest");
      set_z(s, 1, -1, 1);
      s = new_bin(p, "smallest");
      set_z(s, -2, 3, 1);
      close(p);
      pulses.push_back(p);

      // Largest magnitudes
      p = new_pulse(32'hFFFF_FFFF);
      s = new_bin(p, "largest");
      s.prev = '{-16384, -16384, -16384, -16384};
      s.cur = '{-16384, -16384, -16384, -16384};
      s = new_bin(p, "largest");
      s.prev = '{-16384, -16384, -16384, -16384};
      s.cur = '{16383, 16383, 16383, 16383};
      s = new_bin(p, "largest");
      s.prev = '{-16384, 16383, -16384, 16383};
      s.cur = '{16383, -16384, 16383, -16384};
      close(p);
      pulses.push_back(p);
      p = new_pulse('0);
      s = new_bin(p, "largest");
      s.prev = '{-16384, -16384, -16384, -16384};
      s.cur = '{-16384, -16384, -16384, -16384};
      s = new_bin(p, "largest");
      s.prev = '{-16384, 16383, -16384, 16383};
      s.cur = '{-16384, 16383, -16384, 16383};
      close(p);
      pulses.push_back(p);

      // Magnitudes at and around the threshold, one pulse per threshold
      for (int t = 0; t < 12; t++) begin
        magnitude = (t < 4) ? rng.range(2, 20000) : 1 << rng.range(4, 27);
        p = new_pulse(32'(magnitude));
        foreach (factors[f]) begin
          real target = real'(magnitude) * (1.0 + factors[f]);
          real angle = TwoPi * real'(rng.below(1000)) / 1000.0;
          int  scale = (target > 16000.0) ? int'(target / 16000.0) + 1 : 1;
          s = new_bin(p, "threshold");
          set_z(s, int'(target / scale * $cos(angle)), int'(target / scale * $sin(angle)), scale);
          s = new_bin(p, "threshold axis");
          set_z(s, int'(target / scale), 0, scale);
          s = new_bin(p, "threshold axis");
          set_z(s, 0, -int'(target / scale), scale);
        end
        close(p);
        pulses.push_back(p);
      end

      // Phase wrap across 2^32 in both directions
      p = new_pulse('0);
      for (int k = 0; k < 16; k++) begin
        s = new_bin(p, "wrap up");
        set_z(s, 1000, rng.range(1, 1000), 1);
        s.record.phase = 32'hFFFF_FFFF - 32'(rng.below(8000));
        s = new_bin(p, "wrap down");
        set_z(s, 1000, -rng.range(1, 1000), 1);
        s.record.phase = 32'(rng.below(8000));
        s = new_bin(p, "wrap pi");
        set_opposite(s, 4000);
        s.record.phase = 32'hFFFF_FFFF - 32'(rng.below(40000));
      end
      close(p);
      pulses.push_back(p);

      // A faded bin holds a phase next to the wrap
      p = new_pulse(32'hFFFF_FFFF);
      for (int k = 0; k < 4; k++) begin
        s = new_bin(p, "faded hold");
        random_samples(s);
        s.record.phase = 32'hFFFF_FFFF - 32'(k);
      end
      close(p);
      pulses.push_back(p);

      // Every non-HIT status, then a reinitialized pulse
      p = new_pulse('0);
      for (int k = 0; k < 20; k++) begin
        s = new_bin(p, "status");
        random_samples(s);
        s.status = rec_status_e'(k % 6);
        if (s.status != REC_HIT) s.record.tag = s.record.tag + 1'b1;
      end
      close(p);
      pulses.push_back(p);
      p = new_pulse('0);
      for (int k = 0; k < 10; k++) begin
        s = new_bin(p, "reinit pulse");
        random_samples(s);
        s.status = REC_REINIT;
      end
      close(p);
      pulses.push_back(p);

      // Single-bin pulses back to back
      for (int k = 0; k < 6; k++) begin
        p = new_pulse(k[0] ? 32'hFFFF_FFFF : '0);
        p.gap = 0;
        s = new_bin(p, "single");
        random_samples(s);
        close(p);
        pulses.push_back(p);
      end
    endfunction
  endclass

  // Drives dc_i beats and the ring entries
  class demod_driver;
    virtual tb_demod_if vif;
    jd_bench_rng rng;
    demod_pulse pulses[$];
    demod_stim to_responder[$];
    demod_stim to_scoreboard[$];
    longint sop_tick[int];
    int pulse_pos;
    int bin_pos;
    int idle;
    bit written;

    function new(virtual tb_demod_if vif, jd_bench_rng rng);
      this.vif = vif;
      this.rng = rng;
      pulse_pos = 0;
      bin_pos = 0;
      idle = 0;
      written = 0;
    endfunction

    function bit done();
      return pulse_pos >= pulses.size();
    endfunction

    function void write_ring(demod_pulse p);
      ring_entry_t entry;
      entry = rng.noise() [$bits(ring_entry_t)-1:0];
      entry.valid = 1'b1;
      entry.seq = p.seq;
      entry.cfg.fade_thresh = p.thresh;
      vif.ring[p.ring_idx] = entry;
    endfunction

    // Abandon the pulse in progress, as a reset does
    function void abandon();
      if (!done() && bin_pos != 0) begin
        pulse_pos++;
        bin_pos = 0;
      end
      idle = 0;
      written = 0;
      sop_tick.delete();
    endfunction

    // A ring entry is rewritten only after the pulse four back has left the pipeline
    function bit ring_free(int index, longint tick);
      if (!sop_tick.exists(index - 4)) return 1'b1;
      return tick >= sop_tick[index-4] + RingHoldCycles;
    endfunction

    function void drive_idle();
      dc_bin_t beat;
      beat = rng.noise() [$bits(dc_bin_t)-1:0];
      beat.hdr.valid = 1'b0;
      vif.dc = beat;
    endfunction

    function void step(longint tick, bit last_valid);
      demod_pulse p;
      demod_stim  s;
      drive_idle();
      if (done()) return;
      p = pulses[pulse_pos];

      // Write the entry ahead of the pulse
      if (!written) begin
        if (!ring_free(p.index, tick)) return;
        write_ring(p);
        written = 1;
        idle = p.gap;
      end
      if (idle > 0) begin
        idle--;
        return;
      end
      if (last_valid) return;
      if (bin_pos != 0 && rng.chance(15)) return;

      s = p.stims[bin_pos];
      s.drive_tick = tick;
      vif.dc = s.dc_beat();
      if (s.sop) sop_tick[p.index] = tick;
      to_responder.push_back(s);
      to_scoreboard.push_back(s);
      bin_pos++;
      if (bin_pos == p.stims.size()) begin
        pulse_pos++;
        bin_pos = 0;
        written = 0;
      end
    endfunction
  endclass

  // Answers record requests after the fixed latency
  class demod_responder;
    virtual tb_demod_if vif;
    jd_bench_rng rng;
    demod_model model;
    demod_stim expected[$];
    demod_stim pending[$];
    longint due[$];

    function new(virtual tb_demod_if vif, jd_bench_rng rng, demod_model model);
      this.vif   = vif;
      this.rng   = rng;
      this.model = model;
    endfunction

    function void flush();
      expected.delete();
      pending.delete();
      due.delete();
    endfunction

    function void step(longint tick);
      rec_rsp_t  rsp;
      demod_stim s;

      // Check the request against the driven beat
      if (vif.rec_req.valid) begin
        if (expected.size() == 0) begin
          model.stats.errors++;
          $display("ERROR tick %0d: record request without a driven bin", tick);
        end else begin
          s = expected.pop_front();
          if (tick != s.drive_tick + RequestLatency) begin
            model.fail(s, $sformatf("request at tick %0d, bin driven at %0d", tick, s.drive_tick));
          end
          if (vif.rec_req.bin !== bin_t'(s.bin) || vif.rec_req.sop !== s.sop
              || vif.rec_req.eop !== s.eop || vif.rec_req.ring_idx !== s.ring_idx) begin
            model.fail(s, "request fields differ from the bin");
          end
          pending.push_back(s);
          due.push_back(tick + RecReadLatency);
        end
      end

      // Drive the response or noise
      rsp = rng.noise() [$bits(rec_rsp_t)-1:0];
      rsp.valid = 1'b0;
      if (pending.size() > 0 && due[0] == tick) begin
        s = pending.pop_front();
        void'(due.pop_front());
        rsp = s.response();
      end
      vif.rec_rsp = rsp;
    endfunction
  endclass

  // Compares every dm_o beat with the model
  class demod_scoreboard;
    virtual tb_demod_if vif;
    demod_model model;
    demod_stim expected[$];

    function new(virtual tb_demod_if vif, demod_model model);
      this.vif   = vif;
      this.model = model;
    endfunction

    function void step(longint tick);
      demod_stim s;
      demod_bin_t dm = vif.dm;
      demod_events_t ev = vif.events;

      if (!dm.hdr.valid) begin
        if (ev.fade) begin
          model.stats.errors++;
          $display("ERROR tick %0d: fade event without an output bin", tick);
        end
        return;
      end
      if (expected.size() == 0) begin
        model.stats.errors++;
        $display("ERROR tick %0d: output bin %0d without a driven bin", tick, dm.hdr.bin);
        return;
      end
      s = expected.pop_front();
      if (tick != s.drive_tick + OutputLatency) begin
        model.fail(s, $sformatf("output at tick %0d, bin driven at %0d", tick, s.drive_tick));
      end
      model.check(s, dm, ev);
    endfunction
  endclass

  // Environment and test sequence
  class demod_env;
    virtual tb_demod_if vif;
    jd_bench_rng rng;
    demod_stats stats;
    demod_model model;
    demod_gen gen;
    demod_driver driver;
    demod_responder responder;
    demod_scoreboard scoreboard;
    string test;
    int seed;
    int pulses;
    int reset_at;
    longint tick;

    function new(virtual tb_demod_if vif);
      this.vif = vif;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test)) test = "random";
      if (!$value$plusargs("pulses=%d", pulses)) pulses = 60;
      rng = new(longint'(seed));
      stats = new();
      model = new(stats);
      gen = new(rng);
      driver = new(vif, rng);
      responder = new(vif, rng, model);
      scoreboard = new(vif, model);
      reset_at = -1;
    endfunction

    function void build();
      if (test == "corners") begin
        gen.corner_pulses(driver.pulses);
      end else if (test == "random") begin
        repeat (pulses) driver.pulses.push_back(gen.random_pulse());
        reset_at = pulses / 2;
      end else begin
        $display("TEST FAILED: unknown test %s", test);
        $finish;
      end
    endfunction

    task apply_reset(int cycles);
      vif.rst_n = 1'b0;
      vif.rec_rsp.valid = 1'b0;
      repeat (cycles) begin
        @(negedge vif.clk);
        tick++;
        if (vif.rec_req.valid || vif.dm.hdr.valid || vif.events.fade) begin
          stats.errors++;
          $display("ERROR tick %0d: output valid during reset (request %0b, output %0b, fade %0b)",
                   tick, vif.rec_req.valid, vif.dm.hdr.valid, vif.events.fade);
        end
        driver.drive_idle();
        vif.rec_rsp.valid = 1'b0;
      end
      vif.rst_n = 1'b1;
    endtask

    // Hand the driven bins to the responder and the scoreboard
    function void collect();
      foreach (driver.to_responder[i]) responder.expected.push_back(driver.to_responder[i]);
      foreach (driver.to_scoreboard[i]) scoreboard.expected.push_back(driver.to_scoreboard[i]);
      driver.to_responder.delete();
      driver.to_scoreboard.delete();
    endfunction

    // Reset in the middle of a pulse, then drive the next pulse in the first cycle after it
    task reset_in_traffic();
      int flushed = scoreboard.expected.size();
      $display("[%0d] reset in mid-traffic with %0d bins in flight", tick, flushed);
      driver.abandon();
      responder.flush();
      scoreboard.expected.delete();
      driver.to_responder.delete();
      driver.to_scoreboard.delete();
      apply_reset(3);
      if (!driver.done()) begin
        driver.pulses[driver.pulse_pos].gap = 0;
        driver.step(tick, 1'b0);
        collect();
        if (!vif.dc.hdr.valid) begin
          stats.errors++;
          $display("ERROR tick %0d: no bin driven in the first cycle after reset", tick);
        end
      end
    endtask

    task run();
      bit last_valid;
      bit reset_done;
      int reported;
      build();
      $display("[0] test %s, seed %0d, %0d pulses", test, seed, driver.pulses.size());

      vif.ring = ring_t'('0);
      driver.drive_idle();
      vif.rec_rsp = '0;
      tick = 0;

      // Hold reset over two edges before checking, because the time-0 order is free
      vif.rst_n = 1'b0;
      repeat (2) @(posedge vif.clk);
      apply_reset(5);

      last_valid = 0;
      reset_done = 0;
      reported   = 0;
      while (!driver.done() || scoreboard.expected.size() > 0 || responder.pending.size() > 0) begin
        @(negedge vif.clk);
        tick++;
        scoreboard.step(tick);
        responder.step(tick);
        driver.step(tick, last_valid);
        last_valid = vif.dc.hdr.valid;
        collect();

        if (!reset_done && reset_at >= 0 && driver.pulse_pos >= reset_at && driver.bin_pos > 0
            && scoreboard.expected.size() > 4 && !last_valid) begin
          reset_in_traffic();
          reset_done = 1;
          last_valid = vif.dc.hdr.valid;
        end
        if (driver.pulse_pos / 10 > reported) begin
          reported = driver.pulse_pos / 10;
          $display("[%0d] %0d pulses driven, %0d bins checked, %0d errors", tick, driver.pulse_pos,
                   stats.checked, stats.errors);
        end
        if (tick > Watchdog) begin
          $display("TEST FAILED: watchdog at tick %0d", tick);
          $finish;
        end
      end
      repeat (OutputLatency + 4) begin
        @(negedge vif.clk);
        tick++;
        scoreboard.step(tick);
        responder.step(tick);
        driver.step(tick, 1'b1);
      end
      if (reset_at >= 0) require(reset_done, "reset in mid-traffic");
      report();
    endtask

    function void require(bit condition, string what);
      if (!condition) begin
        stats.errors++;
        $display("ERROR: case not reached: %s", what);
      end
    endfunction

    function void report();
      real rms = (stats.step_count > 0) ? $sqrt(stats.step_sq / stats.step_count) : 0.0;
      $display("[%0d] %0d bins checked: %0d HIT, %0d faded, %0d zero, %0d at +-pi, %0d near pi",
               tick, stats.checked, stats.hit, stats.faded, stats.zero, stats.axis_pi,
               stats.near_pi);
      $display("[%0d] %0d phase wraps, %0d near the threshold, %0d real positive", tick,
               stats.wrapped, stats.at_threshold, stats.axis_zero);
      foreach (stats.not_hit[status]) begin
        rec_status_e name = rec_status_e'(status);
        $display("[%0d] status %s: %0d bins", tick, name.name(), stats.not_hit[status]);
      end
      $display(
          "[%0d] step error %.4f mrad RMS, %.4f mrad peak (bound %.4f), magnitude %.2e peak (bound %.2e)",
          tick, rms * 1.0e3, stats.step_peak * 1.0e3, StepBound * 1.0e3, stats.mag_peak, MagBound);

      // Every run must reach the cases it was written for
      require(stats.checked > 0, "no bin checked");
      require(stats.hit > 0 && stats.faded > 0, "HIT and faded bins");
      require(stats.not_hit.size() > 0, "non-HIT bins");
      if (test == "corners") begin
        require(stats.axis_pi >= 24, "steps of exactly +pi and -pi");
        require(stats.near_pi > 0, "steps next to pi");
        require(stats.zero >= 4, "bins faded to zero");
        require(stats.at_threshold > 0, "magnitudes at the threshold");
        require(stats.wrapped >= 16, "phase wraps");
        require(stats.not_hit.size() == 5, "every non-HIT status");
      end
      if (stats.errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors", stats.errors);
      end
    endfunction
  endclass

endpackage
