// Transaction-level reference model

class jd_pulse_cfg;
  int unsigned period_ns = 10000;
  int unsigned period_frac = 0;
  int unsigned round_trip_ns = 0;
  int unsigned win_offset = 64;
  int unsigned win_length = 1024;
  longint unsigned state_base = 64'h1_0000_0000;
  int unsigned nco_inc = 32'h3000_0000;
  bit mf_set = 0;
  int unsigned mf_shift = 0;
  longint unsigned fade_thresh = 0;
  int unsigned gauge = 1;
  int unsigned hp_k = 0;
  int unsigned out_mode = 1;
  int unsigned avg_log2 = 0;
  int unsigned out_shift = 8;
  int unsigned gate_bins = 43;

  // Chirped launch and compression, used when chirp is set. LAUNCH_MODE changes only between armings.
  bit chirp = 0;
  int chirp_f0 = 0;
  int chirp_rate = 0;
  int unsigned chirp_bins = 64;
  int unsigned dac_amp = 4096;
  int unsigned comp_bins = 64;
  bit comp_set = 0;
  int unsigned comp_shift = 16;

  // Trace selection, where a count of 0 selects the whole window
  int unsigned trace_start = 0;
  int unsigned trace_count = 0;
  int unsigned trace_stride = 1;

  function int unsigned sel_count();
    return trace_count == 0 ? win_length : trace_count;
  endfunction

  // Window bin of trace sample i
  function int unsigned sel_bin(int unsigned i);
    return trace_start + i * trace_stride;
  endfunction

  function jd_pulse_cfg copy();
    jd_pulse_cfg other = new();
    other.period_ns = period_ns;
    other.period_frac = period_frac;
    other.round_trip_ns = round_trip_ns;
    other.win_offset = win_offset;
    other.win_length = win_length;
    other.state_base = state_base;
    other.nco_inc = nco_inc;
    other.mf_set = mf_set;
    other.mf_shift = mf_shift;
    other.fade_thresh = fade_thresh;
    other.gauge = gauge;
    other.hp_k = hp_k;
    other.out_mode = out_mode;
    other.avg_log2 = avg_log2;
    other.out_shift = out_shift;
    other.gate_bins = gate_bins;
    other.chirp = chirp;
    other.chirp_f0 = chirp_f0;
    other.chirp_rate = chirp_rate;
    other.chirp_bins = chirp_bins;
    other.dac_amp = dac_amp;
    other.comp_bins = comp_bins;
    other.comp_set = comp_set;
    other.comp_shift = comp_shift;
    other.trace_start = trace_start;
    other.trace_count = trace_count;
    other.trace_stride = trace_stride;
    return other;
  endfunction

  // Fields whose change reinitializes a pulse
  function bit geometry_differs(jd_pulse_cfg other);
    return win_offset != other.win_offset || win_length != other.win_length ||
        state_base != other.state_base || nco_inc != other.nco_inc || mf_set != other.mf_set ||
        (chirp && (chirp_f0 != other.chirp_f0 || chirp_rate != other.chirp_rate ||
                   chirp_bins != other.chirp_bins || comp_bins != other.comp_bins || comp_set != other.comp_set));
  endfunction

  // Bins that the capture opens, with the compressor's look-ahead in chirp mode
  function int unsigned capture_length();
    return chirp ? win_length + comp_bins - 1 : win_length;
  endfunction

  // Bins for which a window counts as open when the capture decides on the next launch
  function int unsigned open_length();
    return chirp ? capture_length() + 512 : win_length;
  endfunction

  // Chirp fields of header beat 2, bits 57:36
  function logic [21:0] header_chirp();
    if (!chirp) return '0;
    return {10'(comp_bins), 10'(chirp_bins), comp_set, 1'b1};
  endfunction

  // Launch gate width in serializer bins
  function int unsigned gate_width();
    return chirp ? 16 * chirp_bins : gate_bins;
  endfunction

  // Fields whose change restarts the high-pass state
  function bit filter_differs(jd_pulse_cfg other);
    return gauge != other.gauge || hp_k != other.hp_k || out_mode != other.out_mode;
  endfunction

  function string describe();
    string text = $sformatf({"period %0d ns offset %0d length %0d L %0d k %0d mode %0d avg %0d shift %0d fade %0d",
                             " select %0d+%0d*%0d"}, period_ns, win_offset, win_length, gauge, hp_k, out_mode,
                            avg_log2, out_shift, fade_thresh, trace_start, sel_count(), trace_stride);
    if (chirp)
      text = {text, $sformatf(" chirp f0 %0d rate %0d bins %0d comp bins %0d set %0d shift %0d", chirp_f0, chirp_rate,
                              chirp_bins, comp_bins, comp_set, comp_shift)};
    return text;
  endfunction
endclass

// Expected content of one trace
class jd_expected;
  jd_pulse_cfg cfg;
  bit reinit;
  bit hp_reset;
  bit after_refused;
  int value[];
  bit dont_care[];
  int tolerance[];
  real step[];
  bit step_checked[];
  int unsigned stream_invalid;
  int unsigned other_invalid;
  int unsigned faded;
  int unsigned ovr;
  int unsigned faded_slack;
  int unsigned invalid_slack;

  // Whole-window counts, which the event counters see whatever the selection
  int unsigned win_stream_invalid;
  int unsigned win_faded;
  int unsigned win_faded_slack;
  int unsigned win_ovr;

  // Window bin of each trace sample
  int unsigned sel[];

  // Chirp mode: error bound of a stored sample in LSB per part, overranged and clamped bins whose flag the
  // model cannot decide, and the whole-window count of clamped bins
  real sample_tolerance;
  int unsigned ovr_slack;
  int unsigned win_ovr_slack;
  int unsigned win_sat;
  int unsigned win_sat_slack;
endclass

typedef class jd_front_model;

class jd_ref_model;
  // Largest step error the phase target allows, in step LSB (4 mrad)
  real step_peak_lsb = 0.004 * 65536.0 / 6.283185307179586;

  // Largest stored-sample error of the sample path, in 15-bit LSB per component
  real sample_error = 2.0;

  // Relative margin around the fading threshold where either decision is accepted
  real fade_margin = 0.03;

  // Per-bin record state
  real rec_xr[];
  real rec_xi[];
  real rec_yr[];
  real rec_yi[];
  int unsigned rec_phase[];
  int rec_hp[];
  bit taint[];
  real phase_err[];
  real hp_err[];

  jd_pulse_cfg prev_cfg;
  bit armed_fresh;

  int unsigned pulses;

  // Sample path model that makes the NCO loads and keeps the window timing
  jd_front_model front;

  // Reset, window start and increment change of the pulse that the sample path model ran last, handed over by it
  static bit window_noted;
  static longint window_cycle_r;
  static longint window_c0;
  static longint window_change;

  // Reset that the launch state belongs to
  longint launch_cycle_r = -1;

  // Whether the last launch was refused by the capture, and the launches and refusals since construction
  bit after_refused;
  int unsigned launch_events;
  int unsigned win_overlap_events;

  // Bins of the last pulse left unsettled by an increment change
  int unsigned unsettled_bins;

  // Compressor model of chirp mode, shared with the environment that writes its sets
  jd_comp_model comp;

  // RMS difference per part between the design's bin samples and this model's ahead of the compressor, in LSB,
  // and the multiple of the propagated RMS that bounds a compressed sample
  real front_rms = 0.35;
  real comp_sigmas = 6.0;

  // Last compressed pulse: error bound per part, and per bin whether the overrange or clamp flag is undecided
  // and whether a part is clamped
  real comp_error;
  bit comp_ovr_unsure[];
  bit comp_sat[];
  bit comp_sat_unsure[];

  function new(jd_front_model front);
    this.front = front;
    armed_fresh = 1;
    pulses = 0;
  endfunction

  function void resize(int unsigned count);
    if (rec_xr.size() >= count) return;
    rec_xr = new[count] (rec_xr);
    rec_xi = new[count] (rec_xi);
    rec_yr = new[count] (rec_yr);
    rec_yi = new[count] (rec_yi);
    rec_phase = new[count] (rec_phase);
    rec_hp = new[count] (rec_hp);
    taint = new[count] (taint);
    phase_err = new[count] (phase_err);
    hp_err = new[count] (hp_err);
  endfunction

  // Start again at the next arming, whose first pulse is reinitialized
  function void rearm();
    armed_fresh = 1;
  endfunction

  static function void note_window(longint cycle_r, longint c0, longint change);
    window_noted = 1;
    window_cycle_r = cycle_r;
    window_c0 = c0;
    window_change = change;
  endfunction

  // Return to the state that reset leaves, once for each new cycle R
  function void follow_reset(longint cycle_r);
    front.follow_reset();
    if (cycle_r == launch_cycle_r) return;
    after_refused = 0;
    launch_cycle_r = cycle_r;
  endfunction

  // First port cycle of the slot that holds the window start of a launch at port position launch_pos
  static function longint window_start(jd_pulse_cfg cfg, longint cycle_r, longint launch_pos);
    longint c0 = (launch_pos + 4 * longint'(cfg.win_offset)) >>> 3;
    if (((c0 - cycle_r) % 2) != 0) c0--;
    return c0;
  endfunction

  // Capture decision, which the sample path model makes when it notes the launch. Note every launch in launch
  // order, and a launch before the pulse ahead of it is run, because its increment load can fall in that
  // pulse's last bins.
  function bit accepts_launch(jd_pulse_cfg cfg, longint cycle_r, longint launch_pos);
    follow_reset(cycle_r);
    return front.launches[front.note_launch(cfg, launch_pos)].accepted;
  endfunction

  // Follow a launch that the capture refuses. It opens no window and has no load at c_0, but its ring
  // index and sequence number are used up, so the next pulse finds no record of its own predecessor.
  function void refuse_launch(jd_pulse_cfg cfg, longint cycle_r, longint launch_pos);
    if (accepts_launch(cfg, cycle_r, launch_pos))
      $error("reference model: launch at position %0d taken as refused, but the capture accepts it", launch_pos);
    prev_cfg = cfg;
    armed_fresh = 0;
    after_refused = 1;
    launch_events++;
    win_overlap_events++;
  endfunction

  // Count the first bins of a pulse whose filter samples precede the last increment change up to its c_0
  function int unsigned nco_unsettled();
    if (!window_noted) begin
      $error("reference model: pulse without the window timing of the sample path model");
      return 0;
    end
    window_noted = 0;
    follow_reset(window_cycle_r);
    return unsettled_of_window();
  endfunction

  static function int unsigned unsettled_of_window();
    longint distance;
    if (window_change < 0) return 0;
    distance = window_c0 - window_change;
    return distance >= 53 ? 0 : int'((52 - distance) / 2) + 1;
  endfunction

  // Compress the bins of one chirp-mode pulse in place: the W + C - 1 bins of the capture window become the W
  // bins of the trace. An unsettled input zeroes every output bin that uses it, and an output bin is overranged
  // when one of its input bins is or when a part is clamped.
  function void compress(jd_pulse_cfg cfg, ref real xr[], ref real xi[], ref real yr[], ref real yi[],
                         ref bit ovr[]);
    int unsigned length = cfg.win_length;
    int unsigned inputs = cfg.capture_length();
    int unsigned unsettled;
    real in_xr[$], in_xi[$], in_yr[$], in_yi[$];
    real out_xr[$], out_xi[$], out_yr[$], out_yi[$];
    real h_re[1024], h_im[1024];
    real norm = 0.0;
    bit in_ovr[];
    if (comp == null) begin
      $error("reference model: chirp-mode pulse without a compressor model");
      return;
    end
    if (!window_noted) $error("reference model: chirp-mode pulse without the window timing of the sample path model");
    if (xr.size() != inputs) $error("reference model: %0d input bins for a capture window of %0d", xr.size(), inputs);
    unsettled = unsettled_of_window();

    // Zero the unsettled inputs, as the downconverter does
    for (int n = 0; n < int'(inputs); n++) begin
      bit zero = n < int'(unsettled);
      in_xr.push_back(zero ? 0.0 : xr[n]);
      in_xi.push_back(zero ? 0.0 : xi[n]);
      in_yr.push_back(zero ? 0.0 : yr[n]);
      in_yi.push_back(zero ? 0.0 : yi[n]);
    end
    comp.correlate(int'(cfg.comp_set), int'(cfg.comp_shift), int'(length), int'(cfg.comp_bins), in_xr, in_xi,
                   out_xr, out_xi);
    comp.correlate(int'(cfg.comp_set), int'(cfg.comp_shift), int'(length), int'(cfg.comp_bins), in_yr, in_yi,
                   out_yr, out_yi);

    // Bound the compressed error by the propagated front-end error and the compressor's own 0.5625 LSB
    comp.reference(int'(cfg.comp_set), h_re, h_im);
    foreach (h_re[j]) norm += h_re[j] * h_re[j] + h_im[j] * h_im[j];
    comp_error = 0.5625 + comp_sigmas * front_rms * $sqrt(norm) / (2.0 ** cfg.comp_shift);

    in_ovr = ovr;
    xr = new[length];
    xi = new[length];
    yr = new[length];
    yi = new[length];
    ovr = new[length];
    comp_ovr_unsure = new[length];
    comp_sat = new[length];
    comp_sat_unsure = new[length];
    for (int b = 0; b < int'(length); b++) begin
      real parts[4];
      parts = '{out_xr[b], out_xi[b], out_yr[b], out_yi[b]};
      for (int j = 0; j < int'(cfg.comp_bins) && b + j < int'(inputs); j++) if (in_ovr[b+j]) ovr[b] = 1;
      if (b < int'(unsettled)) parts = '{0.0, 0.0, 0.0, 0.0};

      // Clamp where the rounded part leaves the symmetric 15-bit range
      foreach (parts[i]) begin
        real magnitude = parts[i] < 0.0 ? -parts[i] : parts[i];
        if (magnitude > 16383.5 - comp_error && magnitude < 16383.5 + comp_error) comp_sat_unsure[b] = 1;
        if (magnitude > 16383.5) comp_sat[b] = 1;
        parts[i] = jd_front_model::clamp15(parts[i]);
      end
      comp_ovr_unsure[b] = comp_sat_unsure[b] && !ovr[b];
      if (comp_sat[b]) ovr[b] = 1;
      xr[b] = parts[0];
      xi[b] = parts[1];
      yr[b] = parts[2];
      yi[b] = parts[3];
    end
  endfunction

  static function real magnitude(real a, real b, real c, real d);
    return $sqrt(a * a + b * b + c * c + d * d);
  endfunction

  static function longint sat(longint value, longint lo, longint hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  // Run one pulse from the bin samples of the sample path model
  // Bins listed in stream_bad got a streamer status other than HIT, which timing alone decides
  function jd_expected run_pulse(jd_pulse_cfg cfg, ref real xr[], ref real xi[], ref real yr[], ref real yi[],
                                 ref bit ovr[], ref bit stream_bad[]);
    jd_expected exp = new();
    int unsigned length = cfg.win_length;
    int unsigned gauge = cfg.gauge;
    int unsigned navg = 1 << cfg.avg_log2;
    int unsigned k = cfg.hp_k;
    bit hit[];
    bit faded[];
    bit now_taint[];
    int step[];
    longint w[];
    bit w_valid[];
    bit w_taint[];
    real w_err[];
    real e[];
    bit bin_stream[];
    bit bin_other[];
    bit bin_faded[];
    bit bin_faded_slack[];

    resize(length);

    // Zero the bins whose filter samples precede an increment change, as the downconverter does
    unsettled_bins = nco_unsettled();
    for (int b = 0; b < int'(unsettled_bins) && b < int'(length); b++) begin
      xr[b] = 0.0;
      xi[b] = 0.0;
      yr[b] = 0.0;
      yi[b] = 0.0;
    end
    exp.cfg = cfg;
    exp.sample_tolerance = cfg.chirp ? comp_error : sample_error;
    exp.reinit = armed_fresh || (prev_cfg != null && cfg.geometry_differs(prev_cfg));
    exp.hp_reset = prev_cfg != null && cfg.filter_differs(prev_cfg);
    exp.after_refused = after_refused;
    exp.value = new[length];
    exp.dont_care = new[length];
    exp.tolerance = new[length];
    exp.step = new[length];
    exp.step_checked = new[length];
    hit = new[length];
    faded = new[length];
    now_taint = new[length];
    step = new[length];
    w = new[length];
    w_valid = new[length];
    w_taint = new[length];
    w_err = new[length];
    e = new[length];
    bin_stream = new[length];
    bin_other = new[length];
    bin_faded = new[length];
    bin_faded_slack = new[length];

    // Demodulate every bin against its record
    for (int b = 0; b < int'(length); b++) begin
      real zr, zi, mag, step_real;
      bit faded_for_sure;
      hit[b] = !exp.reinit && !after_refused && !(b < stream_bad.size() && stream_bad[b]);
      bin_stream[b] = !exp.reinit && !hit[b];
      if (!hit[b]) begin
        step[b] = 0;
        rec_phase[b] = 0;
        taint[b] = 0;
        phase_err[b] = 0.0;
      end else begin
        zr = xr[b] * rec_xr[b] + xi[b] * rec_xi[b] + yr[b] * rec_yr[b] + yi[b] * rec_yi[b];
        zi = xi[b] * rec_xr[b] - xr[b] * rec_xi[b] + yi[b] * rec_yr[b] - yr[b] * rec_yi[b];
        mag = $sqrt(zr * zr + zi * zi);

        // Allow the phase target or, on weak bins, the angle that the sample rounding can turn
        e[b] = 2.0 * exp.sample_tolerance * 1.4142135623730951 * 65536.0 / 6.283185307179586 *
            (1.0 / (magnitude(xr[b], xi[b], yr[b], yi[b]) + 1.0e-9) +
             1.0 / (magnitude(rec_xr[b], rec_xi[b], rec_yr[b], rec_yi[b]) + 1.0e-9));
        if (e[b] < step_peak_lsb) e[b] = step_peak_lsb;
        e[b] += 1.0;
        faded[b] = (mag == 0.0) || (mag < real'(cfg.fade_thresh));

        // Decide a bin far below the threshold as faded in chirp mode whatever its step, because a faded bin holds
        // its phase
        faded_for_sure = mag == 0.0 || mag < real'(cfg.fade_thresh) * (1.0 - fade_margin);
        if (cfg.fade_thresh != 0 && mag >= real'(cfg.fade_thresh) * (1.0 - fade_margin) &&
            mag <= real'(cfg.fade_thresh) * (1.0 + fade_margin))
          now_taint[b] = 1;
        step_real = (mag == 0.0) ? 0.0 : $atan2(zi, zr) * 65536.0 / 6.283185307179586;
        exp.step[b] = step_real;
        if (32768.0 - (step_real < 0 ? -step_real : step_real) < e[b] && !(cfg.chirp && faded_for_sure))
          now_taint[b] = 1;
        if (faded[b]) begin
          step[b] = 0;
        end else begin
          step[b] = int'($floor(step_real + 0.5));
          if (step[b] >= 32768) step[b] -= 65536;
          rec_phase[b] += int'(step[b]);
          phase_err[b] += e[b];
          exp.step_checked[b] = !now_taint[b];
        end
        if (now_taint[b]) taint[b] = 1;
      end
    end

    // Gauge pair, high-pass and output word
    for (int b = 0; b < int'(length); b++) begin
      bit good_b = hit[b] && !faded[b];
      bit pair_good = b >= int'(gauge) && good_b && hit[b-gauge] && !faded[b-gauge];
      longint y0, u, v, y, x, delta;
      real ey0;
      y0 = (exp.hp_reset || !hit[b]) ? 0 : longint'(rec_hp[b]);
      ey0 = (exp.hp_reset || !hit[b]) ? 0.0 : hp_err[b];
      if (pair_good) begin
        delta = longint'(step[b]) - longint'(step[b-gauge]);
        x = longint'(int'(rec_phase[b] - rec_phase[b-gauge]));
        u = y0 + delta * 256;
        v = (k == 0) ? u : u - ((u + (longint'(1) << (k - 1))) >>> k);
        y = sat(v, -(longint'(1) << 29), (longint'(1) << 29) - 1);
        w_valid[b] = 1;
        case (cfg.out_mode)
          0: begin
            w[b] = y;
            w_err[b] = (ey0 + (e[b] + e[b-gauge]) * 256.0) + 1.0;
            w_taint[b] = taint[b] || taint[b-gauge];
          end
          1: begin
            w[b] = v - y0;
            w_err[b] = (e[b] + e[b-gauge]) * 256.0 + ((k == 0) ? 0.0 : ey0 / real'(1 << k)) + 1.0;
            w_taint[b] = now_taint[b] || now_taint[b-gauge];
          end
          default: begin
            w[b] = x;
            w_err[b] = phase_err[b] + phase_err[b-gauge];
            w_taint[b] = taint[b] || taint[b-gauge];
          end
        endcase
        hp_err[b] = (ey0 + (e[b] + e[b-gauge]) * 256.0) + 1.0;
        rec_hp[b] = int'(y);
      end else begin
        w_valid[b] = 0;
        w_taint[b] = now_taint[b] || (b >= int'(gauge) && now_taint[b-gauge]);
        rec_hp[b] = hit[b] ? int'(y0) : 0;
        hp_err[b] = hit[b] ? ey0 : 0.0;
      end
    end

    // Average, scale and count
    for (int b = 0; b < int'(length); b++) begin
      bit valid = b >= int'(navg) - 1;
      bit care = 1;
      longint sum = 0;
      real err = 0.0;
      int unsigned h = cfg.avg_log2 + cfg.out_shift;
      longint r;
      for (int i = 0; i < int'(navg) && b - i >= 0; i++) begin
        if (!w_valid[b-i]) valid = 0;
        if (w_taint[b-i]) care = 0;
        sum += w[b-i];
        err += w_err[b-i];
      end
      if (valid) begin
        r = (h == 0) ? sum : (sum + (longint'(1) << (h - 1))) >>> h;
        exp.value[b] = int'(sat(r, -32767, 32767));
      end else begin
        exp.value[b] = -32768;
      end
      exp.tolerance[b] = int'($ceil(err / real'(longint'(1) << h))) + 1;
      exp.dont_care[b] = !care;
      bin_other[b] = exp.value[b] == -32768 && (exp.reinit || hit[b]);
      bin_faded[b] = hit[b] && faded[b];
      bin_faded_slack[b] = now_taint[b] && hit[b];
      if (bin_stream[b]) exp.win_stream_invalid++;
      if (bin_faded[b]) exp.win_faded++;
      if (bin_faded_slack[b]) exp.win_faded_slack++;
      if (ovr[b]) exp.win_ovr++;
      if (cfg.chirp) begin
        if (comp_ovr_unsure[b]) exp.win_ovr_slack++;
        if (comp_sat[b]) exp.win_sat++;
        if (comp_sat_unsure[b]) exp.win_sat_slack++;
      end
    end

    // Count the selected bins for the trailer
    exp.sel = new[cfg.sel_count()];
    foreach (exp.sel[i]) begin
      int unsigned b = cfg.sel_bin(i);
      exp.sel[i] = b;
      if (b >= length) continue;
      if (bin_stream[b]) exp.stream_invalid++;
      if (bin_other[b]) exp.other_invalid++;
      if (bin_faded[b]) exp.faded++;
      if (bin_faded_slack[b]) exp.faded_slack++;
      if (exp.dont_care[b]) exp.invalid_slack++;
      if (ovr[b]) exp.ovr++;
      if (cfg.chirp && comp_ovr_unsure[b]) exp.ovr_slack++;
    end

    // Keep the current samples for the next pulse
    for (int b = 0; b < int'(length); b++) begin
      rec_xr[b] = xr[b];
      rec_xi[b] = xi[b];
      rec_yr[b] = yr[b];
      rec_yi[b] = yi[b];
    end
    prev_cfg = cfg;
    armed_fresh = 0;
    after_refused = 0;
    launch_events++;
    pulses++;
    return exp;
  endfunction
endclass
