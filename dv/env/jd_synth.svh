// Rayleigh backscatter synthesizer

class jd_synth;
  typedef struct {
    int unsigned position;
    real amplitude;
    real cycles_per_pulse;
    real phase;
  } tone_t;

  typedef struct {
    int unsigned lo;
    int unsigned hi;
  } span_t;

  typedef struct {
    int unsigned position;
    real amplitude;
  } point_t;

  // Knobs
  int unsigned fiber_bins = 70000;
  int unsigned delay_bins = 64;
  int unsigned gate_bins = 43;
  real rms_codes = 1500.0;
  real laser_step_rad = 0.7;
  bit simple;

  // Gaussian pulse of full width at half maximum gate_bins instead of the bare gate
  bit smooth;

  // Share of a common polarized scatterer (0 keeps X and Y independent), its state, and the scatterer density
  real pol_mix = 0.0;
  real pol_angle = 0.7853981633974483;
  real pol_phase = 0.0;
  real density = 1.0;

  tone_t tones[$];
  span_t fades[$];

  // Chirp of the launches, in place of the gated pulse while chirp_bins is not 0: start offset from the carrier in
  // 2^-32 cycles per DAC sample, rate in 2^-40 cycles per DAC sample squared, length in bins
  int chirp_f0;
  int chirp_rate;
  int unsigned chirp_bins;

  // Point scatterers in place of the random ones while points_only is set, each with a random phase per polarization
  point_t points[$];
  bit points_only;

  // Fiber positions whose echo sample of channel X is forced to full scale, one converter sample each
  int unsigned glints[$];

  // Launches seen, in pin positions
  longint launches[$];
  int unsigned pulse_count;
  real laser_phase;

  local jd_rng rng;
  local real hx_re[];
  local real hx_im[];
  local real hy_re[];
  local real hy_im[];
  local real sx_re[];
  local real sx_im[];
  local real sy_re[];
  local real sy_im[];
  local real fx_re[];
  local real fx_im[];
  local real fy_re[];
  local real fy_im[];
  local longint rise;
  local bit active;

  function new(longint unsigned seed);
    rng = new(seed);
    active = 0;
    pulse_count = 0;
    laser_phase = 0.0;
  endfunction

  // Chirp phase in cycles at a given number of serializer bins after its origin, tau = offset / 4 DAC samples
  static function real chirp_cycles(int f0, int rate, longint offset);
    real tau = real'(offset) / 4.0;
    return real'(f0) * tau / 4294967296.0 + real'(rate) * tau * tau / 2199023255552.0;
  endfunction

  // Draw the scatterers along the fiber, one per serializer bin
  function void build();
    real sigma = rms_codes * 1.4142135623730951 / $sqrt(real'(chirp_bins != 0 ? 16 * chirp_bins : gate_bins)) /
        1.4142135623730951;
    hx_re = new[fiber_bins];
    hx_im = new[fiber_bins];
    hy_re = new[fiber_bins];
    hy_im = new[fiber_bins];
    sx_re = new[fiber_bins + 1];
    sx_im = new[fiber_bins + 1];
    sy_re = new[fiber_bins + 1];
    sy_im = new[fiber_bins + 1];
    for (int m = 0; m < int'(fiber_bins); m++) begin
      hx_re[m] = simple ? 0.0 : sigma * rng.gauss();
      hx_im[m] = simple ? 0.0 : sigma * rng.gauss();
      hy_re[m] = simple ? 0.0 : sigma * rng.gauss();
      hy_im[m] = simple ? 0.0 : sigma * rng.gauss();
    end
    if (!simple && (pol_mix > 0.0 || density < 1.0)) polarize(sigma);
    if (points_only) place_points();
    foreach (fades[i])
      for (int m = int'(fades[i].lo); m < int'(fades[i].hi) && m < int'(fiber_bins); m++) begin
        hx_re[m] = 0.0;
        hx_im[m] = 0.0;
        hy_re[m] = 0.0;
        hy_im[m] = 0.0;
      end
  endfunction

  // Mix a common scatterer of the drawn polarization state into both channels and thin the scatterers out
  // Draw only here, so that scenes without these knobs keep their random sequence
  local function void polarize(real sigma);
    real keep = $sqrt(1.0 - pol_mix);
    real common = $sqrt(2.0 * pol_mix);
    real cx = common * $cos(pol_angle);
    real cy = common * $sin(pol_angle);
    real rotate_re = $cos(pol_phase);
    real rotate_im = $sin(pol_phase);
    real thin = 1.0 / $sqrt(density);
    for (int m = 0; m < int'(fiber_bins); m++) begin
      real g_re = sigma * rng.gauss();
      real g_im = sigma * rng.gauss();
      real scale = rng.uniform() < density ? thin : 0.0;
      hx_re[m] = scale * (keep * hx_re[m] + cx * g_re);
      hx_im[m] = scale * (keep * hx_im[m] + cx * g_im);
      hy_re[m] = scale * (keep * hy_re[m] + cy * (rotate_re * g_re - rotate_im * g_im));
      hy_im[m] = scale * (keep * hy_im[m] + cy * (rotate_re * g_im + rotate_im * g_re));
    end
  endfunction

  // Replace the scatterers by the listed points, each of the given complex amplitude in codes at its echo's peak
  local function void place_points();
    for (int m = 0; m < int'(fiber_bins); m++) begin
      hx_re[m] = 0.0;
      hx_im[m] = 0.0;
      hy_re[m] = 0.0;
      hy_im[m] = 0.0;
    end
    foreach (points[i]) begin
      real phase_x = 6.283185307179586 * rng.uniform();
      real phase_y = 6.283185307179586 * rng.uniform();
      int m = int'(points[i].position);
      if (m >= int'(fiber_bins)) continue;
      hx_re[m] = points[i].amplitude * $cos(phase_x);
      hx_im[m] = points[i].amplitude * $sin(phase_x);
      hy_re[m] = 0.5 * points[i].amplitude * $cos(phase_y);
      hy_im[m] = 0.5 * points[i].amplitude * $sin(phase_y);
    end
  endfunction

  // Strain phase of the fiber at m for pulse n, each tone acting beyond its position
  function real strain(int m, int unsigned n);
    real psi = 0.0;
    foreach (tones[i])
      if (m >= int'(tones[i].position))
        psi += tones[i].amplitude *
            $sin(6.283185307179586 * tones[i].cycles_per_pulse * real'(n) + tones[i].phase);
    return psi;
  endfunction

  // Start the echo of a launch whose edge reaches the pin at pin_rise
  function void launch(longint pin_rise);
    real re, im, c, s, psi;
    launches.push_back(pin_rise);
    rise = pin_rise;
    active = 1;
    laser_phase += laser_step_rad * rng.gauss();
    if (simple) begin
      pulse_count++;
      return;
    end
    sx_re[0] = 0.0;
    sx_im[0] = 0.0;
    sy_re[0] = 0.0;
    sy_im[0] = 0.0;
    for (int m = 0; m < int'(fiber_bins); m++) begin
      psi = laser_phase + strain(m, pulse_count);
      c = $cos(psi);
      s = $sin(psi);
      sx_re[m+1] = sx_re[m] + hx_re[m] * c - hx_im[m] * s;
      sx_im[m+1] = sx_im[m] + hx_re[m] * s + hx_im[m] * c;
      sy_re[m+1] = sy_re[m] + hy_re[m] * c - hy_im[m] * s;
      sy_im[m+1] = sy_im[m] + hy_re[m] * s + hy_im[m] * c;
    end
    if (chirp_bins != 0) convolve_chirp();
    else if (smooth) shape();
    pulse_count++;
  endfunction

  // Radix-2 FFT in place, e^(-j) forward and e^(+j) inverse, unscaled
  static function void fft(ref real re[], ref real im[], input bit inverse);
    int size = re.size();
    for (int a = 1, r = 0; a < size; a++) begin
      int step = size >> 1;
      while (r & step) begin
        r ^= step;
        step >>= 1;
      end
      r |= step;
      if (a < r) begin
        real swap = re[a];
        re[a] = re[r];
        re[r] = swap;
        swap = im[a];
        im[a] = im[r];
        im[r] = swap;
      end
    end
    for (int span = 1; span < size; span *= 2) begin
      real angle = (inverse ? 3.141592653589793 : -3.141592653589793) / real'(span);
      for (int k = 0; k < span; k++) begin
        real wr = $cos(angle * real'(k));
        real wi = $sin(angle * real'(k));
        for (int top = k; top < size; top += 2 * span) begin
          int bottom = top + span;
          real pr = re[bottom] * wr - im[bottom] * wi;
          real pi = re[bottom] * wi + im[bottom] * wr;
          re[bottom] = re[top] - pr;
          im[bottom] = im[top] - pi;
          re[top] += pr;
          im[top] += pi;
        end
      end
    end
  endfunction

  // Convolve the rotated scatterers with the chirp's complex envelope by overlap-save, one output per serializer
  // bin from the origin of the first scatterer's echo
  local function void convolve_chirp();
    int length = 16 * int'(chirp_bins);
    int size = 4096;
    int hop;
    int total = int'(fiber_bins) + length - 1;
    real kernel_re[], kernel_im[];
    real bx_re[], bx_im[], by_re[], by_im[];
    while (size < 2 * length) size *= 2;
    hop = size - length + 1;
    kernel_re = new[size];
    kernel_im = new[size];
    for (int t = 0; t < length; t++) begin
      real cycles = chirp_cycles(chirp_f0, chirp_rate, t);
      cycles -= $floor(cycles);
      kernel_re[t] = $cos(6.283185307179586 * cycles);
      kernel_im[t] = $sin(6.283185307179586 * cycles);
    end
    fft(kernel_re, kernel_im, 0);
    fx_re = new[total];
    fx_im = new[total];
    fy_re = new[total];
    fy_im = new[total];
    for (int first = 0; first < total; first += hop) begin
      bx_re = new[size];
      bx_im = new[size];
      by_re = new[size];
      by_im = new[size];

      // Take the block's scatterers from the prefix sums, which hold the rotation of this pulse
      for (int i = 0; i < size; i++) begin
        int m = first - (length - 1) + i;
        if (m < 0 || m >= int'(fiber_bins)) continue;
        bx_re[i] = sx_re[m+1] - sx_re[m];
        bx_im[i] = sx_im[m+1] - sx_im[m];
        by_re[i] = sy_re[m+1] - sy_re[m];
        by_im[i] = sy_im[m+1] - sy_im[m];
      end
      fft(bx_re, bx_im, 0);
      fft(by_re, by_im, 0);
      for (int f = 0; f < size; f++) begin
        real r = bx_re[f] * kernel_re[f] - bx_im[f] * kernel_im[f];
        real q = bx_re[f] * kernel_im[f] + bx_im[f] * kernel_re[f];
        bx_re[f] = r;
        bx_im[f] = q;
        r = by_re[f] * kernel_re[f] - by_im[f] * kernel_im[f];
        q = by_re[f] * kernel_im[f] + by_im[f] * kernel_re[f];
        by_re[f] = r;
        by_im[f] = q;
      end
      fft(bx_re, bx_im, 1);
      fft(by_re, by_im, 1);
      for (int i = length - 1; i < size && first + i - (length - 1) < total; i++) begin
        int d = first + i - (length - 1);
        fx_re[d] = bx_re[i] / real'(size);
        fx_im[d] = bx_im[i] / real'(size);
        fy_re[d] = by_re[i] / real'(size);
        fy_im[d] = by_im[i] / real'(size);
      end
    end
  endfunction

  // Fiber position of the scatterer whose echo starts at core-port position q, or -1 before the first launch
  function longint fiber_position(longint q);
    if (!active) return -1;
    return q - rise - longint'(delay_bins);
  endfunction

  // Whether the converter sample at core-port position q carries a glint
  function bit glint(longint q);
    longint d = fiber_position(q);
    foreach (glints[i]) if (d >= longint'(glints[i]) && d < longint'(glints[i]) + 4) return 1;
    return 0;
  endfunction

  // Convolve the rotated scatterers with the Gaussian pulse, centred where the gate would be
  local function void shape();
    real sigma = real'(gate_bins) / 2.3548200450309493;
    real centre = real'(gate_bins - 1) / 2.0;
    int reach = int'($ceil(4.0 * sigma));
    int first = int'($floor(centre)) - reach;
    int count = 2 * reach + 2;
    int length = int'(fiber_bins) + int'(gate_bins) + reach + 1;
    real weight[];
    real norm = $sqrt(real'(gate_bins) / (sigma * 1.7724538509055159));
    weight = new[count];
    foreach (weight[j]) begin
      real offset = real'(first + j) - centre;
      weight[j] = norm * $exp(-offset * offset / (2.0 * sigma * sigma));
    end
    fx_re = new[length];
    fx_im = new[length];
    fy_re = new[length];
    fy_im = new[length];
    for (int d = 0; d < length; d++)
      for (int j = 0; j < count; j++) begin
        int m = d - first - j;
        if (m < 0 || m >= int'(fiber_bins)) continue;
        fx_re[d] += weight[j] * (sx_re[m+1] - sx_re[m]);
        fx_im[d] += weight[j] * (sx_im[m+1] - sx_im[m]);
        fy_re[d] += weight[j] * (sy_re[m+1] - sy_re[m]);
        fy_im[d] += weight[j] * (sy_im[m+1] - sy_im[m]);
      end
  endfunction

  // Complex field at core-port position q for both polarizations
  function void field(longint q, output real xr, output real xi, output real yr, output real yi);
    longint d, lo, hi;
    xr = 0.0;
    xi = 0.0;
    yr = 0.0;
    yi = 0.0;
    if (!active) return;
    d = q - rise - longint'(delay_bins);
    if (d < 0) return;
    if (simple) begin
      if (d < longint'(fiber_bins)) begin
        xr = rms_codes * $cos(laser_phase);
        xi = rms_codes * $sin(laser_phase);
        yr = 0.5 * rms_codes * $cos(laser_phase + 1.0);
        yi = 0.5 * rms_codes * $sin(laser_phase + 1.0);
      end
      return;
    end
    if (smooth || chirp_bins != 0) begin
      if (d < longint'(fx_re.size())) begin
        xr = fx_re[d];
        xi = fx_im[d];
        yr = fy_re[d];
        yi = fy_im[d];
      end
      return;
    end
    hi = d + 1;
    lo = d + 1 - longint'(gate_bins);
    if (lo < 0) lo = 0;
    if (hi > longint'(fiber_bins)) hi = longint'(fiber_bins);
    if (lo >= hi) return;
    xr = sx_re[hi] - sx_re[lo];
    xi = sx_im[hi] - sx_im[lo];
    yr = sy_re[hi] - sy_re[lo];
    yi = sy_im[hi] - sy_im[lo];
  endfunction
endclass

class jd_converter;
  typedef enum {
    SRC_SYNTH,
    SRC_RAMP,
    SRC_PRBS,
    SRC_ZERO
  } source_e;

  source_e source = SRC_SYNTH;
  real noise_codes = 1.0;
  real carrier_per_bin = 3.0 / 64.0;
  jd_synth synth;

  local jd_rng rng;

  function new(longint unsigned seed, jd_synth synth_h);
    rng = new(seed);
    synth = synth_h;
  endfunction

  function logic signed [AdcWidth-1:0] quantize(real value);
    real r = $floor(value + 0.5);
    if (r > 8191.0) r = 8191.0;
    if (r < -8192.0) r = -8192.0;
    return AdcWidth'($rtoi(r));
  endfunction

  // Codes of both polarizations at core-port position q
  function void sample(longint q, output logic signed [AdcWidth-1:0] x, output logic signed [AdcWidth-1:0] y);
    real xr, xi, yr, yi, c, s, arg;
    case (source)
      SRC_ZERO: begin
        x = '0;
        y = '0;
      end
      SRC_RAMP: begin
        x = AdcWidth'(q / 4);
        y = AdcWidth'(q / 4);
      end
      default: begin
        synth.field(q, xr, xi, yr, yi);
        arg = carrier_per_bin * real'(q);
        arg = 6.283185307179586 * (arg - $floor(arg));
        c = $cos(arg);
        s = $sin(arg);
        x = quantize(xr * c - xi * s + noise_codes * rng.gauss());
        y = quantize(yr * c - yi * s + noise_codes * rng.gauss());
        if (synth.glints.size() != 0 && synth.glint(q)) x = 14'sd8191;
      end
    endcase
  endfunction
endclass
