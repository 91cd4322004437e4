// Sample path model in real arithmetic

class jd_front_model;
  localparam int G[4] = '{39738, -8870, 2222, -322};
  localparam int H[10] = '{41373, -12891, 6747, -3903, 2275, -1272, 661, -307, 120, -35};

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

  // First and one past the last cycle of the last modelled window, and whether a launch came since reset
  longint window_first;
  longint window_end;
  bit launched;

  // Last increment change up to the last pulse's c_0, or -1
  longint nco_change;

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
    window_first = -1;
    window_end = -1;
    launched = 0;
  endfunction

  // Restart once for each new cycle R
  function void follow_reset();
    if (cycle_r != nco_cycle_r) nco_reset();
  endfunction

  // Load an increment at port cycle c, which carries the phase of lane 0 there into the new ramp
  function void nco_load(longint c, int unsigned increment);
    int j;

    // Keep the later of two loads in one cycle
    if (ramp_start.size() > 1 && ramp_start[$] == c) begin
      void'(ramp_start.pop_back());
      void'(ramp_phase.pop_back());
      void'(ramp_increment.pop_back());
    end

    j = ramp_of(c - 1);
    if (increment == ramp_increment[j]) return;
    if (c <= ramp_start[$]) begin
      $error("reference model: NCO load at cycle %0d, before a later load at %0d", c, ramp_start[$]);
      return;
    end

    // Take the phase before listing the new ramp, because nco_phase finds its ramp by start cycle
    ramp_phase.push_back(nco_phase(c, 0));
    ramp_start.push_back(c);
    ramp_increment.push_back(increment);
  endfunction

  // Load a launch's increment where its ring index reaches ring_idx, at c_L - 1 or after a window open then,
  // and return that cycle. Only the first launch since reset keeps the ring index of the cycle before, so it
  // makes no such load and gives -1.
  function longint launch_load(int unsigned increment, longint launch_cycle);
    longint load = launch_cycle - 1;
    if (!launched) begin
      launched = 1;
      return -1;
    end

    // A pending window's own load at its c_0 would come after this one, in a pulse already modelled
    if (load < window_first && increment != ramp_increment[$])
      $error("reference model: increment change by a launch ahead of a pending window is not modelled");
    if (window_end > load) load = window_end;
    nco_load(load, increment);
    return load;
  endfunction

  // Make the only load of a launch that the capture refuses, and return its cycle if it changed the increment
  function longint refused_load(jd_pulse_cfg cfg, longint launch_pos);
    longint load;
    follow_reset();
    load = launch_load(cfg.nco_inc, launch_pos >>> 3);
    return (load >= 0 && ramp_start[$] == load) ? load : -1;
  endfunction

  // First cycle of the ramp in force at port cycle c if it follows a load, or -1
  function longint change_before(longint c);
    int j = ramp_of(c);
    return j > 0 ? ramp_start[j] : -1;
  endfunction

  // Compute the bins of one pulse from the logged converter codes
  function void run(jd_pulse_cfg cfg, longint launch_pos, longint log_start, ref shortint log_x[$],
                    ref shortint log_y[$], output real xr[], output real xi[], output real yr[],
                    output real yi[], output bit ovr[]);
    longint p = launch_pos + 4 * longint'(cfg.win_offset);
    int unsigned length = cfg.win_length;
    longint first, last;
    int ncyc;
    real mxr[], mxi[], myr[], myi[];
    bit cyc_ovr[];
    real y1xr[], y1xi[], y1yr[], y1yi[];
    int nslot;
    real uxr[], uxi[], uyr[], uyi[];
    real norm;

    // Locate the window's first slot and the alignment phase
    c0 = jd_ref_model::window_start(cfg, cycle_r, launch_pos);
    align = int'(p - 8 * c0);

    // Load the increment at c_L - 1, or after a window still open then, and again at c_0
    follow_reset();
    void'(launch_load(cfg.nco_inc, launch_pos >>> 3));
    nco_load(c0, cfg.nco_inc);
    nco_change = change_before(c0);
    window_first = c0;
    window_end = c0 + 2 * longint'(length);
    jd_ref_model::note_window(cycle_r, c0, nco_change);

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
