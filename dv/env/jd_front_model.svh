// Sample path model in real arithmetic

class jd_front_model;
  localparam int G[4] = '{39738, -8870, 2222, -322};
  localparam int H[10] = '{41373, -12891, 6747, -3903, 2275, -1272, 661, -307, 120, -35};

  // Port cycles after its slot start up to which the filters of a bin take samples
  localparam longint FilterLead = 54;

  // Matched-filter coefficients as written through the registers
  int coef[2][16][32];

  // First port cycle after reset
  longint cycle_r;

  // NCO phase ramps since reset: first port cycle, phase of its lane 0 and increment of each
  localparam int unsigned ResetIncrement = 32'h3000_0000;
  longint ramp_start[$];
  int unsigned ramp_phase[$];
  int unsigned ramp_increment[$];
  longint nco_cycle_r = -1;

  // Launches since reset in launch order, with the window of each accepted one
  typedef struct {
    longint pos;
    longint cycle;
    int unsigned increment;
    bit accepted;
    longint c0;
    longint window_end;
    longint open_end;
  } launch_t;
  launch_t launches[$];

  // Last port cycle whose NCO phase a modelled pulse used
  longint modelled_until;

  // Last increment change up to the last pulse's c_0, or -1
  longint nco_change;

  // First increment change after the last pulse's c_0 that its filters reach, or -1, and the last bins it reaches
  longint tail_change;
  int unsigned tail_bins;

  // Trim as programmed
  int x_offset = 0;
  int unsigned x_gain = 16'h4000;
  int y_offset = 0;
  int unsigned y_gain = 16'h4000;

  // Results of the last pulse
  longint c0;
  int unsigned align;

  // Gaussian template of full width at half maximum gate_bins instead of the gate, to match a smooth pulse
  bit smooth;

  // Fill every phase of one set with an interpolating low-pass of the given DC gain: a Kaiser-windowed sinc with
  // its cutoff at 0.4375 of the bin rate, so a chirp of up to 100 MHz from the carrier passes and each phase
  // delays the bin-rate signal by its sixteenth of a bin
  function void make_interpolator(int unsigned set, real gain);
    localparam real Cutoff = 0.4375;
    localparam real Beta = 6.0;
    localparam real HalfSpan = 16.5;
    for (int a = 0; a < 16; a++)
      for (int t = 0; t < 32; t++) begin
        real tau = 16.0 - real'(t) - real'(a) / 16.0;
        real arg = 3.141592653589793 * 2.0 * Cutoff * tau;
        real sinc = (tau == 0.0) ? 1.0 : $sin(arg) / arg;
        real ratio = tau / HalfSpan;
        real window = bessel0(Beta * $sqrt(1.0 - ratio * ratio)) / bessel0(Beta);
        coef[set][a][t] = int'($floor(4096.0 * gain * 2.0 * Cutoff * sinc * window + 0.5));
      end
  endfunction

  static function real bessel0(real x);
    real sum = 1.0;
    real term = 1.0;
    for (int k = 1; k < 30; k++) begin
      term = term * (x / (2.0 * real'(k))) * (x / (2.0 * real'(k)));
      sum += term;
    end
    return sum;
  endfunction

  // Reference of a chirp at the bin rate: the echo of a point at a bin centre through phase 0 of the matched
  // filter set, h(j) = sum over taps of coef(t) c(16 (j + 16 - t)) for j < C, where c is the transmitted chirp's
  // complex envelope in serializer bins after its origin
  function void chirp_reference(jd_pulse_cfg cfg, output real h_re[$], output real h_im[$]);
    int unsigned length = 16 * cfg.chirp_bins;
    h_re.delete();
    h_im.delete();
    for (int j = 0; j < int'(cfg.comp_bins); j++) begin
      real sum_re = 0.0, sum_im = 0.0;
      for (int t = 0; t < 32; t++) begin
        int position = 16 * (j + 16 - t);
        real cycles;
        if (position < 0 || position >= int'(length)) continue;
        cycles = jd_synth::chirp_cycles(cfg.chirp_f0, cfg.chirp_rate, position);
        sum_re += real'(coef[cfg.mf_set][0][t]) * $cos(6.283185307179586 * cycles);
        sum_im += real'(coef[cfg.mf_set][0][t]) * $sin(6.283185307179586 * cycles);
      end
      h_re.push_back(sum_re);
      h_im.push_back(sum_im);
    end
  endfunction

  // Fill every phase of one set from a pulse envelope of the given width in serializer bins
  function void make_coefficients(int unsigned set, int unsigned gate_bins, real scale);
    real half = real'(gate_bins) / 32.0;
    real sigma = real'(gate_bins) / 16.0 / 2.3548200450309493;
    for (int a = 0; a < 16; a++)
      for (int t = 0; t < 32; t++) begin
        real tau = 16.0 - real'(t) - real'(a) / 16.0;
        real mag = tau < 0 ? -tau : tau;
        real wv = half + 0.5 - mag;
        if (wv > 1.0) wv = 1.0;
        if (wv < 0.0) wv = 0.0;
        if (smooth) wv = $exp(-tau * tau / (2.0 * sigma * sigma));
        coef[set][a][t] = int'($floor(scale * wv + 0.5));
      end
  endfunction

  static function int trim_int(int code, int offset, int unsigned gain, output bit ovr);
    longint v = ((longint'(code) <<< 2) + longint'(offset)) * longint'(gain);
    longint s = (v + 8192) >>> 14;
    ovr = (code == -8192) || (code == 8191) || s > 32767 || s < -32768;
    if (s > 32767) s = 32767;
    if (s < -32768) s = -32768;
    return int'(s);
  endfunction

  static function real trim_real(int code, int offset, int unsigned gain);
    real s = (real'(code) * 4.0 + real'(offset)) * real'(gain) / 16384.0;
    if (s > 32767.0) s = 32767.0;
    if (s < -32768.0) s = -32768.0;
    return s;
  endfunction

  // Index of the phase ramp that holds port cycle c
  function int ramp_of(longint c);
    for (int j = ramp_start.size() - 1; j > 0; j--)
      if (ramp_start[j] <= c) return j;
    return 0;
  endfunction

  // NCO phase of lane i at port cycle c
  function int unsigned nco_phase(longint c, int unsigned i);
    int j = ramp_of(c);
    return ramp_phase[j] + int'(2 * (c - ramp_start[j]) + longint'(i)) * ramp_increment[j];
  endfunction

  // Restart the phase ramp from reset, where the phase of a constant increment is (2(c - R) + 10 + i) times it
  function void nco_reset();
    ramp_start = '{cycle_r};
    ramp_phase = '{10 * ResetIncrement};
    ramp_increment = '{ResetIncrement};
    nco_cycle_r = cycle_r;
    launches.delete();
    modelled_until = -1;
  endfunction

  // Restart once for each new cycle R
  function void follow_reset();
    if (cycle_r != nco_cycle_r) nco_reset();
  endfunction

  // Load an increment at port cycle c, which carries the phase of lane 0 there into the new ramp
  function void nco_load(longint c, int unsigned increment);
    if (increment == ramp_increment[$]) return;
    if (c <= ramp_start[$]) begin
      $error("reference model: NCO load at cycle %0d, before a later load at %0d", c, ramp_start[$]);
      return;
    end

    // Take the phase before listing the new ramp, because nco_phase finds its ramp by start cycle
    ramp_phase.push_back(nco_phase(c, 0));
    ramp_start.push_back(c);
    ramp_increment.push_back(increment);
  endfunction

  // Launch whose ring index is on ring_idx in port cycle c, or -1 for the value that reset leaves, and whether
  // c lies in that launch's window
  function int ring_launch(longint c, output bit in_window);
    int latest = -1;
    in_window = 0;
    for (int i = launches.size() - 1; i >= 0; i--) begin
      if (latest < 0 && launches[i].cycle - 1 <= c) latest = i;
      if (!launches[i].accepted) continue;
      if (c >= launches[i].c0 && c < launches[i].window_end) begin
        in_window = 1;
        return i;
      end

      // Windows never overlap, so no earlier one holds c
      if (latest >= 0 && launches[i].window_end <= c) break;
    end
    return latest;
  endfunction

  // The ring has four entries and the first launch since reset takes the entry that reset leaves on ring_idx
  static function int unsigned ring_of(int launch);
    return launch < 0 ? 0 : launch % 4;
  endfunction

  // Make the loads of every port cycle from a given one on, where ring_idx changes outside a window or a
  // window opens
  function void nco_rebuild(longint from);
    longint candidates[$];
    longint last_cycle = -1;
    string before_loads = loads_between(from, modelled_until);

    // Drop the ramps that start in the span
    while (ramp_start.size() > 1 && ramp_start[$] >= from) begin
      void'(ramp_start.pop_back());
      void'(ramp_phase.pop_back());
      void'(ramp_increment.pop_back());
    end

    // List the cycles in which ring_idx can change, scanning back to the last window that ends before the span
    for (int i = launches.size() - 1; i >= 0; i--) begin
      if (launches[i].cycle - 1 >= from) candidates.push_back(launches[i].cycle - 1);
      if (launches[i].accepted) begin
        if (launches[i].window_end < from) break;
        candidates.push_back(launches[i].window_end);
        if (launches[i].c0 >= from) candidates.push_back(launches[i].c0);
      end
    end
    candidates.sort();

    // Load the entry on ring_idx at a window's c_0 and wherever ring_idx changes outside windows
    foreach (candidates[n]) begin
      longint c = candidates[n];
      bit in_window, prior_in_window;
      int current, prior;
      if (c == last_cycle) continue;
      last_cycle = c;
      current = ring_launch(c, in_window);
      prior = ring_launch(c - 1, prior_in_window);
      if (current < 0) continue;
      if (in_window ? launches[current].c0 == c : ring_of(current) != ring_of(prior))
        nco_load(c, launches[current].increment);
    end

    // A load into samples that a modelled pulse has used would leave that pulse wrong
    if (from <= modelled_until && loads_between(from, modelled_until) != before_loads)
      $error("reference model: a launch noted after the pulses before it changes the NCO loads from cycle %0d on, in samples that a modelled pulse used up to cycle %0d",
             from, modelled_until);
  endfunction

  // Loads that changed the increment from one cycle to another, as text
  function string loads_between(longint first, longint last);
    string text = "";
    foreach (ramp_start[j])
      if (ramp_start[j] >= first && ramp_start[j] <= last)
        text = {text, $sformatf(" %0d:%08h", ramp_start[j], ramp_increment[j])};
    return text;
  endfunction

  // Follow a launch in launch order and decide whether the capture takes it: a launch is refused when it comes
  // before the last window has opened, or when its window would start while the last one is still open. Noting
  // a launch again returns its place.
  function int note_launch(jd_pulse_cfg cfg, longint launch_pos);
    launch_t entry;
    int last = -1;
    follow_reset();
    foreach (launches[i])
      if (launches[i].pos == launch_pos) return i;
    if (launches.size() > 0 && launch_pos < launches[$].pos)
      $error("reference model: launch at position %0d noted after a later one at %0d", launch_pos, launches[$].pos);
    entry.pos = launch_pos;
    entry.cycle = launch_pos >>> 3;
    entry.increment = cfg.nco_inc;
    entry.c0 = jd_ref_model::window_start(cfg, cycle_r, launch_pos);
    entry.window_end = entry.c0 + 2 * longint'(cfg.capture_length());
    entry.open_end = entry.c0 + 2 * longint'(cfg.open_length());
    for (int i = launches.size() - 1; i >= 0 && last < 0; i--)
      if (launches[i].accepted) last = i;
    entry.accepted = last < 0 || (entry.cycle >= launches[last].c0 && entry.c0 >= launches[last].open_end);
    launches.push_back(entry);
    nco_rebuild(entry.cycle - 1);
    return launches.size() - 1;
  endfunction

  // First cycle of the ramp in force at port cycle c if it follows a load, or -1
  function longint change_before(longint c);
    int j = ramp_of(c);
    return j > 0 ? ramp_start[j] : -1;
  endfunction

  // Compute the bins of one pulse from the logged converter codes, look-ahead bins included in chirp mode
  function void run(jd_pulse_cfg cfg, longint launch_pos, longint log_start, ref shortint log_x[$],
                    ref shortint log_y[$], output real xr[], output real xi[], output real yr[],
                    output real yi[], output bit ovr[]);
    longint p = launch_pos + 4 * longint'(cfg.win_offset);
    int unsigned length = cfg.capture_length();
    longint first, last;
    int ncyc;
    real mxr[], mxi[], myr[], myi[];
    bit cyc_ovr[];
    real y1xr[], y1xi[], y1yr[], y1yi[];
    int nslot;
    real uxr[], uxi[], uyr[], uyi[];
    real norm;
    int index;

    // Follow the launch, whose loads and those of every launch noted after it are on the phase ramps
    index = note_launch(cfg, launch_pos);
    if (!launches[index].accepted) $error("reference model: pulse run for a launch that the capture refuses");

    // Locate the window's first slot and the alignment phase
    c0 = launches[index].c0;
    align = int'(p - 8 * c0);

    // Hand the last increment change up to c_0 to the unsettled-bin rule
    nco_change = change_before(c0);
    jd_ref_model::note_window(cycle_r, c0, nco_change);
    if (c0 + 2 * longint'(length) - 2 + FilterLead > modelled_until)
      modelled_until = c0 + 2 * longint'(length) - 2 + FilterLead;

    // Find the bins from ceil((c_N - c_0 - 54) / 2) on, which take samples after a later change
    tail_change = -1;
    tail_bins = 0;
    foreach (ramp_start[j])
      if (tail_change < 0 && ramp_start[j] > c0 && ramp_start[j] <= c0 + 2 * longint'(length) - 2 + FilterLead) begin
        tail_change = ramp_start[j];
        tail_bins = length - int'((tail_change - c0 - FilterLead + 1) >>> 1);
        if (tail_bins > length) tail_bins = length;
      end

    // Mix every sample of the span to baseband
    first = c0 - 64;
    last = c0 + 2 * longint'(length) + 64;
    ncyc = int'(last - first + 1);
    mxr = new[2 * ncyc];
    mxi = new[2 * ncyc];
    myr = new[2 * ncyc];
    myi = new[2 * ncyc];
    cyc_ovr = new[ncyc];
    for (int n = 0; n < ncyc; n++)
      for (int i = 0; i < 2; i++) begin
        longint c = first + n;
        longint index = (8 * c + 4 * i - log_start) / 4;
        int code_x = 0, code_y = 0;
        real sx, sy, theta, cs, sn;
        bit ox, oy;
        if (index >= 0 && index < log_x.size()) begin
          code_x = log_x[index];
          code_y = log_y[index];
        end
        void'(trim_int(code_x, x_offset, x_gain, ox));
        void'(trim_int(code_y, y_offset, y_gain, oy));
        if (ox || oy) cyc_ovr[n] = 1;
        sx = trim_real(code_x, x_offset, x_gain);
        sy = trim_real(code_y, y_offset, y_gain);
        theta = 6.283185307179586 * real'(nco_phase(c, i)) / 4294967296.0;
        cs = $cos(theta) * 32767.0 / 16384.0;
        sn = $sin(theta) * 32767.0 / 16384.0;
        mxr[2*n+i] = sx * cs;
        mxi[2*n+i] = -sx * sn;
        myr[2*n+i] = sy * cs;
        myi[2*n+i] = -sy * sn;
      end

    // First half-band, one output per cycle centred on lane 0
    y1xr = new[ncyc];
    y1xi = new[ncyc];
    y1yr = new[ncyc];
    y1yi = new[ncyc];
    for (int n = 4; n < ncyc - 4; n++) begin
      real axr = 65536.0 * mxr[2*n], axi = 65536.0 * mxi[2*n];
      real ayr = 65536.0 * myr[2*n], ayi = 65536.0 * myi[2*n];
      for (int k = 1; k <= 4; k++) begin
        int hi = 2 * (n + k - 1) + 1, lo = 2 * (n - k) + 1;
        axr += real'(G[k-1]) * (mxr[hi] + mxr[lo]);
        axi += real'(G[k-1]) * (mxi[hi] + mxi[lo]);
        ayr += real'(G[k-1]) * (myr[hi] + myr[lo]);
        ayi += real'(G[k-1]) * (myi[hi] + myi[lo]);
      end
      y1xr[n] = axr / 131072.0;
      y1xi[n] = axi / 131072.0;
      y1yr[n] = ayr / 131072.0;
      y1yi[n] = ayi / 131072.0;
    end

    // Second half-band at every slot start from bin -16
    nslot = int'(length) + 32;
    uxr = new[nslot];
    uxi = new[nslot];
    uyr = new[nslot];
    uyi = new[nslot];
    for (int j = 0; j < nslot; j++) begin
      int n = int'(c0 - first) + 2 * (j - 16);
      real axr = 65536.0 * y1xr[n], axi = 65536.0 * y1xi[n];
      real ayr = 65536.0 * y1yr[n], ayi = 65536.0 * y1yi[n];
      for (int k = 1; k <= 10; k++) begin
        int hi = n + 2 * k - 1, lo = n - 2 * k + 1;
        axr += real'(H[k-1]) * (y1xr[hi] + y1xr[lo]);
        axi += real'(H[k-1]) * (y1xi[hi] + y1xi[lo]);
        ayr += real'(H[k-1]) * (y1yr[hi] + y1yr[lo]);
        ayi += real'(H[k-1]) * (y1yi[hi] + y1yi[lo]);
      end
      uxr[j] = axr / 131072.0;
      uxi[j] = axi / 131072.0;
      uyr[j] = ayr / 131072.0;
      uyi[j] = ayi / 131072.0;
    end

    // Matched filter with the pulse's phase
    xr = new[length];
    xi = new[length];
    yr = new[length];
    yi = new[length];
    ovr = new[length];
    norm = real'(longint'(1) << (12 + cfg.mf_shift));
    for (int b = 0; b < int'(length); b++) begin
      real axr = 0.0, axi = 0.0, ayr = 0.0, ayi = 0.0;
      int n = int'(c0 - first) + 2 * b;
      for (int t = 0; t < 32; t++) begin
        int j = b + 16 - t + 16;
        real cv = real'(coef[cfg.mf_set][align][t]);
        axr += cv * uxr[j];
        axi += cv * uxi[j];
        ayr += cv * uyr[j];
        ayi += cv * uyi[j];
      end
      xr[b] = clamp15(axr / norm);
      xi[b] = clamp15(axi / norm);
      yr[b] = clamp15(ayr / norm);
      yi[b] = clamp15(ayi / norm);
      ovr[b] = cyc_ovr[n] || cyc_ovr[n+1];
    end
  endfunction

  static function real clamp15(real value);
    if (value > 16383.0) return 16383.0;
    if (value < -16383.0) return -16383.0;
    return value;
  endfunction
endclass
