// Pulse compressor reference model

class jd_comp_model;
  localparam int Length = jd_pkg::CompLength;
  localparam int Hop = jd_pkg::CompHop;
  localparam int AddrBits = jd_pkg::HAddrWidth;
  localparam int OutLimit = 16383;
  localparam int HLimit = 131071;
  localparam real TwoPi = 6.283185307179586;

  // H memory as stored, address a holds H(rev(a))
  int h_mem_i[jd_pkg::CompSets][Length];
  int h_mem_q[jd_pkg::CompSets][Length];

  // Coefficients of load_reference outside the H range
  int range_errors;

  int reverse[Length];
  real cos_table[Length];
  real sin_table[Length];

  function new();
    for (int a = 0; a < Length; a++) begin
      int r = 0;
      for (int bit_index = 0; bit_index < AddrBits; bit_index++) begin
        r |= ((a >> bit_index) & 1) << (AddrBits - 1 - bit_index);
      end
      reverse[a]   = r;
      cos_table[a] = $cos(TwoPi * real'(a) / real'(Length));
      sin_table[a] = $sin(TwoPi * real'(a) / real'(Length));
    end
    foreach (h_mem_i[s, a]) begin
      h_mem_i[s][a] = 0;
      h_mem_q[s][a] = 0;
    end
    range_errors = 0;
  endfunction

  function int rev(int addr);
    return reverse[addr];
  endfunction

  function void write_h(int set, int addr, int i_part, int q_part);
    h_mem_i[set][addr] = i_part;
    h_mem_q[set][addr] = q_part;
  endfunction

  // Unscaled DFT in place, e^(-j) forward and e^(+j) inverse
  function void fft(inout real re[Length], inout real im[Length], input bit inverse);
    real swap;
    for (int a = 0; a < Length; a++) begin
      if (reverse[a] > a) begin
        swap = re[a];
        re[a] = re[reverse[a]];
        re[reverse[a]] = swap;
        swap = im[a];
        im[a] = im[reverse[a]];
        im[reverse[a]] = swap;
      end
    end
    for (int span = 1; span < Length; span *= 2) begin
      int stride = Length / (2 * span);
      for (int start = 0; start < Length; start += 2 * span) begin
        for (int k = 0; k < span; k++) begin
          int  top = start + k;
          int  bottom = top + span;
          real wr = cos_table[k*stride];
          real wi = inverse ? sin_table[k*stride] : -sin_table[k*stride];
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

  // Spectrum of a set in natural order
  function void spectrum(int set, output real h_re[Length], output real h_im[Length]);
    for (int f = 0; f < Length; f++) begin
      h_re[f] = real'(h_mem_i[set][reverse[f]]);
      h_im[f] = real'(h_mem_q[set][reverse[f]]);
    end
  endfunction

  // Reference h_H of a set
  function void reference(int set, output real h_re[1024], output real h_im[1024]);
    real spec_re[Length];
    real spec_im[Length];
    spectrum(set, spec_re, spec_im);
    for (int f = 0; f < Length; f++) spec_im[f] = -spec_im[f];
    fft(spec_re, spec_im, 1'b1);
    for (int j = 0; j < Length; j++) begin
      h_re[j] = spec_re[j] / real'(Length);
      h_im[j] = spec_im[j] / real'(Length);
    end
  endfunction

  // Exact y(b)/2^S for b = 0 .. W-1, block by block
  function void correlate(int set, int shift, int win_length, int comp_bins, const ref real x_re[$],
                          const ref real x_im[$], output real y_re[$], output real y_im[$]);
    real spec_re[Length];
    real spec_im[Length];
    real block_re[Length];
    real block_im[Length];
    real scale = 1.0 / (real'(Length) * (2.0 ** shift));
    int inputs = win_length + comp_bins - 1;
    int blocks = (win_length - 1) / Hop + 1;

    y_re.delete();
    y_im.delete();
    if (win_length <= 0) return;
    if (inputs > x_re.size()) inputs = x_re.size();
    spectrum(set, spec_re, spec_im);

    for (int k = 0; k < blocks; k++) begin
      // Cut the block, zero past the look-ahead
      for (int m = 0; m < Length; m++) begin
        int n = Hop * k + m;
        block_re[m] = (n < inputs) ? x_re[n] : 0.0;
        block_im[m] = (n < inputs) ? x_im[n] : 0.0;
      end

      // Multiply the spectra and transform back
      fft(block_re, block_im, 1'b0);
      for (int f = 0; f < Length; f++) begin
        real pr = block_re[f] * spec_re[f] - block_im[f] * spec_im[f];
        real pi = block_re[f] * spec_im[f] + block_im[f] * spec_re[f];
        block_re[f] = pr;
        block_im[f] = pi;
      end
      fft(block_re, block_im, 1'b1);

      // Keep the first hop of outputs inside the window
      for (int m = 0; m < Hop && Hop * k + m < win_length; m++) begin
        y_re.push_back(block_re[m] * scale);
        y_im.push_back(block_im[m] * scale);
      end
    end
  endfunction

  // Round half to even, then clamp to the symmetric 15-bit range
  static function int out_part(real v, output bit clamped);
    real low = $floor(v);
    real fraction = v - low;
    longint rounded;
    clamped = 1'b0;
    if (low > 1.0e9) begin
      clamped = 1'b1;
      return OutLimit;
    end
    if (low < -1.0e9) begin
      clamped = 1'b1;
      return -OutLimit;
    end
    rounded = longint'(low);
    if (fraction > 0.5 || (fraction == 0.5 && rounded[0])) rounded++;
    if (rounded > OutLimit) begin
      clamped = 1'b1;
      return OutLimit;
    end
    if (rounded < -OutLimit) begin
      clamped = 1'b1;
      return -OutLimit;
    end
    return int'(rounded);
  endfunction

  // H of a C-tap reference, stored in the set and returned in memory order
  function void load_reference(int set, int comp_bins, const ref real h_re[$],
                               const ref real h_im[$], output int h_i[1024], output int h_q[1024]);
    real spec_re[Length];
    real spec_im[Length];
    for (int j = 0; j < Length; j++) begin
      spec_re[j] = (j < comp_bins && j < h_re.size()) ? h_re[j] : 0.0;
      spec_im[j] = (j < comp_bins && j < h_im.size()) ? h_im[j] : 0.0;
    end
    fft(spec_re, spec_im, 1'b0);
    for (int a = 0; a < Length; a++) begin
      // Round half away from zero, then conjugate
      h_i[a] = int'(spec_re[reverse[a]]);
      h_q[a] = -int'(spec_im[reverse[a]]);
      if (h_i[a] > HLimit || h_i[a] < -HLimit || h_q[a] > HLimit || h_q[a] < -HLimit) begin
        range_errors++;
      end
      write_h(set, a, h_i[a], h_q[a]);
    end
  endfunction
endclass
