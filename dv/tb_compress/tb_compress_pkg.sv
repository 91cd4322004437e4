// Pulse compressor testbench classes

package tb_compress_pkg;

  import jd_pkg::*;

  `include "jd_bench_rng.svh"
  `include "jd_comp_model.svh"

  localparam int Latency = CompLatency;
  localparam int Hop = CompHop;
  localparam int Length = CompLength;
  localparam int OutLimit = 16383;
  localparam int HLimit = 131071;
  localparam real TwoPi = 6.283185307179586;

  // The unit's value before its last rounding is within 1/16 of y/2^S
  localparam real ValueBound = 0.0625;
  localparam real OutputBound = 0.5625;

  // Ring entries are written this long before the pulse's bin 0
  localparam int RingLead = 64;

  // Cycles between H writes, as an APB access takes at least two
  localparam int WriteSpacing = 2;

  // One pulse: its settings, input bins and what came out
  class comp_pulse;
    int index;
    ring_idx_t ring_idx;
    int win_length;
    int comp_bins;
    int set;
    int shift;
    string kind;
    int gap;

    // Input bins 0 .. W + C - 2, parts X.I, X.Q, Y.I, Y.Q
    int part[4][$];
    bit ovr[$];
    bit unsettled[$];
    int scatterers[$];

    // Schedule
    bit started;
    bit abandoned;
    bit released;
    longint t0;
    longint last_out;
    longint release_tick;
    int h_version;
    int driven;

    // Expected per output bin
    real exact[4][$];
    bit zero[$];
    bit in_ovr[$];

    // Observed per output bin
    int got[4][$];
    bit seen[$];
    bit got_ovr[$];
    bit got_sat[$];
    int checked;

    function int inputs();
      return win_length + comp_bins - 1;
    endfunction

    function void resize();
      for (int k = 0; k < 4; k++) part[k].delete();
      ovr.delete();
      unsettled.delete();
      repeat (inputs()) begin
        for (int k = 0; k < 4; k++) part[k].push_back(0);
        ovr.push_back(1'b0);
        unsettled.push_back(1'b0);
      end
    endfunction
  endclass

  // One H coefficient write, due before pulse `pulse_due` starts
  class comp_write;
    int set;
    int addr;
    int i_part;
    int q_part;
    int pulse_due;
  endclass

  // Run figures, so a run shows what it reached
  class comp_stats;
    int errors;
    int bin_count;
    int parts;
    int clamped;
    int edge_parts;
    int zeroed;
    int ovr_bins;
    int sat_bins;
    int peaks;
    int pulses_done;
    int bypass_cycles;
    int bypass_bins;
    int writes;
    int late_writes;
    int resets;
    int starts_after_reset;
    int writes_after_reset;
    int abandoned;
    int active;
    real largest_free;
    real worst;
    string worst_where;
    real worst_value;
    int busy_fall_min;
    int busy_fall_max;
    bit positions[Length];

    int error_limit;

    function new();
      if (!$value$plusargs("error_limit=%d", error_limit)) error_limit = 30;
      worst = 0.0;
      worst_where = "none";
      busy_fall_min = 1 << 30;
      busy_fall_max = -(1 << 30);
    endfunction

    int kinds[string];

    // Count errors by the check that found them
    function void error(longint tick, string what, string kind = "other");
      errors++;
      if (!kinds.exists(kind)) kinds[kind] = 0;
      kinds[kind]++;
      if (errors <= error_limit) $display("ERROR [%0d] %s", tick, what);
    endfunction
  endclass

  // Builds references and H sets
  class comp_coef;
    jd_bench_rng rng;
    jd_comp_model scratch;
    string built[$];

    function new(jd_bench_rng rng);
      this.rng = rng;
      scratch  = new();
    endfunction

    // Unit-amplitude reference of C taps
    function void shape(string kind, int taps, ref real h_re[$], ref real h_im[$]);
      h_re.delete();
      h_im.delete();
      for (int j = 0; j < taps; j++) begin
        real angle;
        if (kind == "chirp") begin
          angle = TwoPi * 0.5 * real'(j) * real'(j) / real'(taps);
          h_re.push_back($cos(angle));
          h_im.push_back($sin(angle));
        end else if (kind == "impulse") begin
          h_re.push_back(j == 0 ? 1.0 : 0.0);
          h_im.push_back(0.0);
        end else begin
          h_re.push_back(rng.gauss());
          h_im.push_back(rng.gauss());
        end
      end
    endfunction

    function int largest_part(const ref int h_i[Length], const ref int h_q[Length]);
      int largest = 0;
      for (int a = 0; a < Length; a++) begin
        if (h_i[a] > largest) largest = h_i[a];
        if (-h_i[a] > largest) largest = -h_i[a];
        if (h_q[a] > largest) largest = h_q[a];
        if (-h_q[a] > largest) largest = -h_q[a];
      end
      return largest;
    endfunction

    // Scale a reference so that its largest H part is `peak`, and return H in memory order
    function void build(string kind, int taps, int peak, output int h_i[Length],
                        output int h_q[Length], ref real h_re[$], ref real h_im[$]);
      real scale;
      shape(kind, taps, h_re, h_im);
      scratch.load_reference(0, taps, h_re, h_im, h_i, h_q);
      scale = real'(peak) / real'(largest_part(h_i, h_q) + 1);
      foreach (h_re[j]) begin
        h_re[j] *= scale;
        h_im[j] *= scale;
      end
      scratch.range_errors = 0;
      scratch.load_reference(0, taps, h_re, h_im, h_i, h_q);
      if (scratch.range_errors != 0)
        $display("ERROR: reference %s of %0d taps out of range", kind, taps);
      keep(taps, h_re, h_im, h_i, h_q);
    endfunction

    // Keep a reference and its H as text for the NumPy check of the loading rule
    function void keep(int taps, const ref real h_re[$], const ref real h_im[$],
                       const ref int h_i[Length], const ref int h_q[Length]);
      string text = $sformatf("%0d\n", taps);
      for (int j = 0; j < taps; j++) text = {text, $sformatf("%.17e %.17e\n", h_re[j], h_im[j])};
      for (int a = 0; a < Length; a++) text = {text, $sformatf("%0d %0d\n", h_i[a], h_q[a])};
      built.push_back(text);
    endfunction

    // Random H over the whole range, with `extremes` percent of the parts placed at the limits
    function void full_range(output int h_i[Length], output int h_q[Length],
                             input int unsigned extremes = 3);
      for (int a = 0; a < Length; a++) begin
        h_i[a] = rng.range(-HLimit, HLimit);
        h_q[a] = rng.range(-HLimit, HLimit);
        if (rng.chance(extremes)) h_i[a] = rng.chance(50) ? HLimit : -HLimit;
        if (rng.chance(extremes)) h_q[a] = rng.chance(50) ? HLimit : -HLimit;
      end
    endfunction
  endclass

  // Checks every output cycle and the status outputs
  class comp_scoreboard;
    virtual tb_compress_if vif;
    comp_stats stats;
    comp_pulse expected[longint];
    int expected_bin[longint];
    comp_pulse flight[$];
    int fd_out;

    function new(virtual tb_compress_if vif, comp_stats stats);
      this.vif = vif;
      this.stats = stats;
      fd_out = 0;
    endfunction

    // Expect every output bin of a pulse that has just started
    function void expect_pulse(comp_pulse p);
      for (int b = 0; b < p.win_length; b++) begin
        longint tick = p.t0 + 2 * b + Latency;
        if (expected.exists(tick)) stats.error(tick, "two pulses expect the same output cycle");
        expected[tick] = p;
        expected_bin[tick] = b;
      end
      p.last_out = p.t0 + 2 * (p.win_length - 1) + Latency;
      flight.push_back(p);
    endfunction

    // Forget every pulse in flight, as a reset does
    function void flush();
      foreach (flight[k]) begin
        if (flight[k].checked < flight[k].win_length) begin
          flight[k].abandoned = 1'b1;
          stats.abandoned++;
        end
        flight[k].released = 1'b1;
      end
      flight.delete();
      expected.delete();
      expected_bin.delete();
    endfunction

    function int signed15(logic [IqWidth-1:0] value);
      return int'($signed(value));
    endfunction

    function void check_bin(longint tick, comp_pulse p, int b, dc_bin_t beat, comp_events_t ev);
      int got[4];
      bit sat_must = 1'b0;
      bit sat_may = 1'b0;
      bit near_clamp = 1'b0;
      string where = $sformatf("pulse %0d (%s) bin %0d", p.index, p.kind, b);
      got[0] = signed15(beat.x.i);
      got[1] = signed15(beat.x.q);
      got[2] = signed15(beat.y.i);
      got[3] = signed15(beat.y.q);
      p.seen[b] = 1'b1;
      for (int k = 0; k < 4; k++) p.got[k][b] = got[k];
      p.got_ovr[b] = beat.ovr;
      p.got_sat[b] = ev.sat_bin;
      p.checked++;
      stats.bin_count++;

      // Header
      if (beat.hdr.sop !== (b == 0) || beat.hdr.eop !== (b == p.win_length - 1)
          || beat.hdr.ring_idx !== p.ring_idx || beat.hdr.bin !== bin_t'(b)) begin
        stats.error(tick, $sformatf(
                    "%s: header sop %0b eop %0b ring %0d bin %0d",
                    where,
                    beat.hdr.sop,
                    beat.hdr.eop,
                    beat.hdr.ring_idx,
                    beat.hdr.bin
                    ), "header");
      end

      // Parts against the exact value
      for (int k = 0; k < 4; k++) begin
        real e;
        real err;
        bit  low_clamped;
        bit  high_clamped;
        int  low;
        int  high;
        stats.parts++;
        if (got[k] == -OutLimit - 1)
          stats.error(tick, $sformatf("%s part %0d is -16384", where, k));
        if (p.zero[b]) begin
          if (got[k] != 0) begin
            stats.error(tick, $sformatf(
                        "%s part %0d is %0d, expected 0 (unsettled input)", where, k, got[k]),
                        "unsettled");
          end
          continue;
        end
        e = p.exact[k][b];
        low = jd_comp_model::out_part(e - ValueBound, low_clamped);
        high = jd_comp_model::out_part(e + ValueBound, high_clamped);
        if (low_clamped && high_clamped) begin
          sat_must = 1'b1;
          stats.clamped++;
        end else if (low_clamped || high_clamped) begin
          sat_may = 1'b1;
          stats.edge_parts++;
        end else begin
          if (low > 0 || high < 0) stats.active++;
          if (e > stats.largest_free) stats.largest_free = e;
          if (-e > stats.largest_free) stats.largest_free = -e;
          err = real'(got[k]) - e;
          if (err < 0) err = -err;
          if (err > stats.worst) begin
            stats.worst = err;
            stats.worst_value = e;
            stats.worst_where = $sformatf("%s part %0d", where, k);
          end
        end
        if (e > OutLimit - 1.0 || e < -OutLimit + 1.0) near_clamp = 1'b1;

        // An output one step outside the allowed range is counted apart from larger misses
        if (got[k] < low || got[k] > high) begin
          stats.error(
              tick, $sformatf(
              "%s part %0d is %0d, exact %.4f (allowed %0d to %0d)", where, k, got[k], e, low, high
              ), (got[k] == low - 1 || got[k] == high + 1) ? "value" : "value beyond one step");
        end
      end

      // Saturation and overrange flags
      if (ev.sat_bin) stats.sat_bins++;
      if (beat.ovr) stats.ovr_bins++;
      if (p.zero[b]) stats.zeroed++;
      if (sat_must && !ev.sat_bin)
        stats.error(tick, $sformatf("%s: clamped part without sat_bin", where),
                    near_clamp ? "value" : "flags");
      if (!sat_must && !sat_may && ev.sat_bin)
        stats.error(tick, $sformatf("%s: sat_bin without a clamped part", where),
                    near_clamp ? "value" : "flags");
      if (beat.ovr !== (p.in_ovr[b] | ev.sat_bin)) begin
        stats.error(
            tick, $sformatf(
            "%s: ovr %0b, inputs give %0b and sat_bin %0b", where, beat.ovr, p.in_ovr[b], ev.sat_bin
            ), "flags");
      end
      if (ev.ovr_bin !== beat.ovr)
        stats.error(tick, $sformatf("%s: ovr_bin %0b with ovr %0b", where, ev.ovr_bin, beat.ovr),
                    "flags");
      if (b == p.win_length - 1) finish_pulse(tick, p);
    endfunction

    // Peak of each point scatterer on its own bin
    function void finish_pulse(longint tick, comp_pulse p);
      stats.pulses_done++;
      foreach (p.scatterers[s]) begin
        int  n = p.scatterers[s];
        int  best = -1;
        int  model_best = -1;
        real best_power = -1.0;
        real model_power = -1.0;
        for (int b = n - p.comp_bins + 1; b <= n + p.comp_bins - 1; b++) begin
          real power;
          if (b < 0 || b >= p.win_length) continue;
          power = real'(p.got[0][b]) ** 2 + real'(p.got[1][b]) ** 2;
          if (power > best_power) begin
            best_power = power;
            best = b;
          end
          power = p.exact[0][b] ** 2 + p.exact[1][b] ** 2;
          if (power > model_power) begin
            model_power = power;
            model_best  = b;
          end
        end
        if (model_best != n)
          stats.error(tick, $sformatf(
                      "pulse %0d: model peak of scatterer %0d at %0d", p.index, n, model_best));
        if (best != n) begin
          stats.error(tick, $sformatf(
                      "pulse %0d: peak of the scatterer at bin %0d is on bin %0d", p.index, n, best
                      ), "peak");
        end
        stats.peaks++;
        for (int k = 0; k * Hop <= n && k * Hop <= p.win_length - 1; k++) begin
          if (n - k * Hop < Length) stats.positions[n-k*Hop] = 1'b1;
        end
      end
    endfunction

    // Chirp mode: outputs registered, sampled before the next drive
    function void step(longint tick);
      dc_bin_t beat = vif.pc;
      comp_events_t ev = vif.events;
      logic [CompSets-1:0] busy = vif.comp_busy;
      bit idle_must;
      bit busy_may[CompSets];
      bit busy_must[CompSets];

      if (fd_out != 0 && (beat.hdr.valid || ev != '0)) begin
        $fdisplay(fd_out, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", tick,
                  beat.hdr.valid, beat.hdr.sop, beat.hdr.eop, beat.hdr.ring_idx, beat.hdr.bin,
                  beat.ovr, signed15(beat.x.i), signed15(beat.x.q), signed15(beat.y.i), signed15(
                  beat.y.q), ev.sat_bin, ev.ovr_bin);
      end

      // Output bins exactly at their cycle
      if (expected.exists(tick)) begin
        if (beat.hdr.valid !== 1'b1) begin
          stats.error(tick, $sformatf(
                      "pulse %0d bin %0d missing", expected[tick].index, expected_bin[tick]),
                      "timing");
        end else begin
          check_bin(tick, expected[tick], expected_bin[tick], beat, ev);
        end
        expected.delete(tick);
        expected_bin.delete(tick);
      end else if (beat.hdr.valid !== 1'b0 || ev != '0) begin
        stats.error(tick, $sformatf(
                    "output valid %0b bin %0d events %b without an expected bin",
                    beat.hdr.valid,
                    beat.hdr.bin,
                    ev
                    ), "timing");
      end

      // Busy sets and idle from the pulses in flight
      idle_must = 1'b1;
      busy_may  = '{default: 1'b0};
      busy_must = '{default: 1'b0};
      foreach (flight[k]) begin
        comp_pulse p = flight[k];
        longint last_in = p.t0 + 2 * (p.inputs() - 1);
        if (tick > p.t0 && tick <= p.last_out) idle_must = 1'b0;
        if (tick >= p.t0 && tick <= p.last_out) busy_may[p.set] = 1'b1;
        if (tick > p.t0 && tick <= last_in + 1) busy_must[p.set] = 1'b1;
        if (tick > p.t0 + 1 && !busy[p.set] && !p.released) begin
          p.released = 1'b1;
          p.release_tick = tick;
          if (tick - last_in < stats.busy_fall_min) stats.busy_fall_min = int'(tick - last_in);
          if (tick - last_in > stats.busy_fall_max) stats.busy_fall_max = int'(tick - last_in);
        end
        if (tick < p.last_out && tick > p.t0 && vif.idle !== 1'b0) begin
          stats.error(tick, $sformatf("idle_o %b while pulse %0d is in the unit", vif.idle, p.index
                      ), "idle");
        end
      end
      for (int s = 0; s < CompSets; s++) begin
        if (busy_must[s] && busy[s] !== 1'b1)
          stats.error(tick, $sformatf("comp_busy_o[%0d] low while a pulse on it takes input", s),
                      "busy");
        if (!busy_may[s] && busy[s] !== 1'b0)
          stats.error(tick, $sformatf("comp_busy_o[%0d] high with no pulse of that set in flight", s
                      ), "busy");
      end
      if (idle_must && vif.idle !== 1'b1)
        stats.error(tick, "idle_o low with no pulse in the unit", "idle");

      // Drop pulses that have left. A later pulse on the same set keeps the set busy.
      for (int k = flight.size() - 1; k >= 0; k--) begin
        if (tick > flight[k].last_out + 1) begin
          if (!flight[k].released) begin
            bit held = 1'b0;
            foreach (flight[other]) begin
              if (other != k && flight[other].set == flight[k].set && flight[other].t0 < tick)
                held = 1'b1;
            end
            if (!held) begin
              stats.error(tick, $sformatf(
                          "comp_busy_o stayed high after pulse %0d left", flight[k].index), "busy");
            end
            flight[k].released = 1'b1;
          end
          flight.delete(k);
        end
      end
    endfunction

    // Gate mode: the unit is a wire and holds still
    function void step_bypass(longint tick);
      stats.bypass_cycles++;
      if (vif.dc.hdr.valid) stats.bypass_bins++;
      if (vif.pc !== vif.dc) begin
        stats.error(tick, $sformatf("gate mode: pc_o %h differs from dc_i %h", vif.pc, vif.dc),
                    "bypass");
      end
      if (vif.comp_busy !== '0 || vif.events !== '0 || vif.idle !== 1'b1) begin
        stats.error(tick, $sformatf(
                    "gate mode: busy %b events %b idle %b", vif.comp_busy, vif.events, vif.idle),
                    "bypass");
      end
    endfunction

    // Reset: every output is cleared
    function void step_reset(longint tick);
      if (vif.pc.hdr.valid !== 1'b0 || vif.events !== '0 || vif.comp_busy !== '0) begin
        stats.error(
            tick, $sformatf(
            "in reset: valid %b events %b busy %b", vif.pc.hdr.valid, vif.events, vif.comp_busy));
      end
      if (vif.launch_regs.launch_mode == LAUNCH_CHIRP && vif.idle !== 1'b1) begin
        stats.error(tick, "in reset: idle_o low");
      end
    endfunction
  endclass

  // Drives the bins, the ring and the H writes
  class comp_driver;
    virtual tb_compress_if vif;
    jd_bench_rng rng;
    comp_stats stats;
    jd_comp_model model;
    comp_scoreboard scoreboard;
    comp_pulse pulses[$];
    comp_write writes[$];
    int next_pulse;
    comp_pulse current;
    comp_pulse previous;
    longint ring_written[RingDepth];
    int ring_owner[RingDepth];
    longint next_write;
    longint parity_tick;
    longint last_write_tick;
    int version[CompSets];
    int version_count;
    int h_dumped[int];
    bit gate_traffic;
    bit last_gate_valid;
    int hold_before;
    string dump_dir;

    function new(virtual tb_compress_if vif, jd_bench_rng rng, comp_stats stats,
                 jd_comp_model model, comp_scoreboard scoreboard);
      this.vif = vif;
      this.rng = rng;
      this.stats = stats;
      this.model = model;
      this.scoreboard = scoreboard;
      next_pulse = 0;
      current = null;
      previous = null;
      foreach (ring_owner[k]) ring_owner[k] = -1;
      next_write = 0;
      parity_tick = 0;
      last_write_tick = -100;
      version = '{default: 0};
      version_count = 0;
      gate_traffic = 1'b0;
      last_gate_valid = 1'b0;
      hold_before = -1;
    endfunction

    function bit done();
      return next_pulse >= pulses.size() && current == null && writes.size() == 0;
    endfunction

    function void drive_idle();
      dc_bin_t beat;
      h_wr_t   write;
      beat = rng.noise() [$bits(dc_bin_t)-1:0];
      beat.hdr.valid = 1'b0;
      vif.dc = beat;
      vif.dc_unsettled = rng.chance(50);
      write = rng.noise() [$bits(h_wr_t)-1:0];
      write.valid = 1'b0;
      vif.h_wr = write;
    endfunction

    function void write_ring(comp_pulse p);
      ring_entry_t entry;
      entry = rng.noise() [$bits(ring_entry_t)-1:0];
      entry.valid = 1'b1;
      entry.cfg.win_length = len_t'(p.win_length);
      entry.cfg.comp_bins = CompBinsWidth'(p.comp_bins);
      entry.cfg.comp_set = p.set[0];
      entry.cfg.comp_shift = CompShiftWidth'(p.shift);
      vif.ring[p.ring_idx] = entry;
    endfunction

    // Abandon the pulse being driven, as a reset does
    function void abandon();
      if (current != null) begin
        current.abandoned = 1'b1;
        current = null;
      end
      previous = null;
    endfunction

    function bit writes_due(int index);
      foreach (writes[k]) if (writes[k].pulse_due <= index) return 1'b1;
      return 1'b0;
    endfunction

    // A pulse starts once the spacing, the ring entry and its H writes allow
    function bit may_start(longint tick, comp_pulse p);
      longint earliest = 0;
      if (hold_before >= 0 && p.index >= hold_before) return 1'b0;
      if (previous != null) begin
        earliest = previous.t0 + 2 * (previous.inputs() + Hop) + p.gap;
      end
      if (tick < earliest) return 1'b0;
      if (((tick - parity_tick) % 2) != 0) return 1'b0;
      if (writes_due(p.index) || tick < last_write_tick + 4) return 1'b0;
      if (ring_owner[p.ring_idx] != p.index || tick < ring_written[p.ring_idx] + RingLead)
        return 1'b0;
      return 1'b1;
    endfunction

    function void start(longint tick, comp_pulse p);
      real x_re[$];
      real x_im[$];
      real y_re[$];
      real y_im[$];
      p.started = 1'b1;
      p.t0 = tick;
      if (stats.resets > 0 && tick == parity_tick) stats.starts_after_reset++;
      p.driven = 0;
      p.h_version = version[p.set];
      if (!h_dumped.exists(p.h_version)) begin
        h_dumped[p.h_version] = p.set;
        dump_set(tick, p.set, p.h_version);
      end

      // Expected values from the H that the model holds now
      for (int channel = 0; channel < 2; channel++) begin
        x_re.delete();
        x_im.delete();
        for (int n = 0; n < p.inputs(); n++) begin
          x_re.push_back(real'(p.part[2*channel][n]));
          x_im.push_back(real'(p.part[2*channel+1][n]));
        end
        model.correlate(p.set, p.shift, p.win_length, p.comp_bins, x_re, x_im, y_re, y_im);
        p.exact[2*channel]   = y_re;
        p.exact[2*channel+1] = y_im;
      end
      p.zero.delete();
      p.in_ovr.delete();
      for (int b = 0; b < p.win_length; b++) begin
        bit zero = 1'b0;
        bit flag = 1'b0;
        for (int n = b; n < b + p.comp_bins; n++) begin
          zero |= p.unsettled[n];
          flag |= p.ovr[n];
        end
        p.zero.push_back(zero);
        p.in_ovr.push_back(flag);
        p.seen.push_back(1'b0);
        p.got_ovr.push_back(1'b0);
        p.got_sat.push_back(1'b0);
        for (int k = 0; k < 4; k++) p.got[k].push_back(0);
      end
      scoreboard.expect_pulse(p);
      if (previous == null || p.index % 16 == 0) begin
        $display("[%0d] pulse %0d (%s): W %0d, C %0d, set %0d, shift %0d", tick, p.index, p.kind,
                 p.win_length, p.comp_bins, p.set, p.shift);
      end
      previous = p;
      current  = p;
    endfunction

    // Save the set a pulse reads, as the model holds it
    function void dump_set(longint tick, int set, int id);
      int fd;
      if (dump_dir == "") return;
      fd = $fopen($sformatf("%s/h_%0d.txt", dump_dir, id), "w");
      if (fd == 0) begin
        stats.error(tick, $sformatf("cannot write %s/h_%0d.txt", dump_dir, id));
        return;
      end
      for (int a = 0; a < Length; a++)
      $fdisplay(fd, "%0d %0d", model.h_mem_i[set][a], model.h_mem_q[set][a]);
      $fclose(fd);
    endfunction

    // A write may not touch a set that a started pulse still reads
    function bit write_allowed(comp_write w);
      if (w.pulse_due > 0 && (w.pulse_due - 1 >= pulses.size() || !pulses[w.pulse_due-1].started)) begin
        return 1'b0;
      end
      for (int k = 0; k < next_pulse; k++) begin
        if (pulses[k].set == w.set && !pulses[k].released && !pulses[k].abandoned) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void step(longint tick);
      drive_idle();
      if (gate_traffic) drive_gate();
      else drive_chirp(tick);
      drive_write(tick);
    endfunction

    function void drive_chirp(longint tick);
      // Ring entries, in pulse order, once the pulse four back has left
      for (int k = next_pulse; k < pulses.size() && k < next_pulse + 2; k++) begin
        comp_pulse p = pulses[k];
        int old = ring_owner[p.ring_idx];
        if (old == p.index) continue;
        if (old >= 0 && old < pulses.size() && pulses[old].started && !pulses[old].abandoned
            && tick <= pulses[old].t0 + 2 * (pulses[old].win_length - 1) + Latency + 2) begin
          continue;
        end
        if (old >= 0 && old < pulses.size() && !pulses[old].started && !pulses[old].abandoned)
          continue;
        write_ring(p);
        ring_owner[p.ring_idx]   = p.index;
        ring_written[p.ring_idx] = tick;
      end

      // Start the next pulse
      if (current == null && next_pulse < pulses.size()) begin
        if (may_start(tick, pulses[next_pulse])) begin
          start(tick, pulses[next_pulse]);
          next_pulse++;
        end
      end

      // Drive one bin per slot
      if (current != null && ((tick - current.t0) % 2) == 0) begin
        comp_pulse p = current;
        int n = int'((tick - p.t0) / 2);
        dc_bin_t beat;
        beat = rng.noise() [$bits(dc_bin_t)-1:0];
        beat.hdr.valid = 1'b1;
        beat.hdr.sop = (n == 0);
        beat.hdr.eop = (n == p.inputs() - 1);
        beat.hdr.ring_idx = p.ring_idx;
        beat.hdr.bin = bin_t'(n);
        beat.ovr = p.ovr[n];
        beat.x.i = iq_t'(p.part[0][n]);
        beat.x.q = iq_t'(p.part[1][n]);
        beat.y.i = iq_t'(p.part[2][n]);
        beat.y.q = iq_t'(p.part[3][n]);
        vif.dc = beat;
        vif.dc_unsettled = p.unsettled[n];
        p.driven++;
        if (n == p.inputs() - 1) current = null;
      end
    endfunction

    // One H write at most every other cycle
    function void drive_write(longint tick);
      if (writes.size() > 0 && tick >= next_write && write_allowed(writes[0])) begin
        comp_write w = writes.pop_front();
        h_wr_t write;
        write.valid = 1'b1;
        write.set = w.set[0];
        write.addr = HAddrWidth'(w.addr);
        write.i = HCoefWidth'(w.i_part);
        write.q = HCoefWidth'(w.q_part);
        vif.h_wr = write;
        model.write_h(w.set, w.addr, w.i_part, w.q_part);
        if (stats.resets > 0 && tick == parity_tick) stats.writes_after_reset++;
        version_count++;
        version[w.set] = version_count;
        stats.writes++;
        foreach (scoreboard.flight[k]) begin
          if (scoreboard.flight[k].set == w.set && scoreboard.flight[k].checked < scoreboard.flight[k].win_length) begin
            stats.late_writes++;
          end
        end
        last_write_tick = tick;
        next_write = tick + WriteSpacing + (rng.chance(20) ? rng.range(0, 3) : 0);
      end
    endfunction

    // Gate mode traffic: one bin per slot at most, random content
    function void drive_gate();
      dc_bin_t beat;
      if (!last_gate_valid && rng.chance(60)) begin
        beat = rng.noise() [$bits(dc_bin_t)-1:0];
        beat.hdr.valid = 1'b1;
        vif.dc = beat;
      end
      last_gate_valid = vif.dc.hdr.valid;
    endfunction
  endclass

  `include "tb_compress_env.svh"

endpackage
