// FFT engine testbench classes

package tb_pc_fft_pkg;

  `include "jd_bench_rng.svh"

  localparam real TwoPi = 6.283185307179586;
  localparam real Sqrt2 = 1.4142135623730951;

  // Twiddle error of a 22-bit fraction, relative, and the slack for second-order terms
  localparam real TwiddleError = Sqrt2 * 2.0 ** (-23);
  localparam real BoundSlack = 1.0 + 2.0 ** (-20);

  function automatic int unsigned bit_reverse(int unsigned value, int unsigned bits);
    int unsigned result = 0;
    for (int k = 0; k < bits; k++) begin
      result = (result << 1) | ((value >> k) & 1);
    end
    return result;
  endfunction

  // One block in the order of its transform, time samples forward and frequencies inverse
  class fft_block;
    string kind;
    int unsigned gap;
    longint re[];
    longint im[];
    longint unsigned first_cycle;

    function new(string kind, int unsigned length, int unsigned gap);
      this.kind = kind;
      this.gap = gap;
      re = new[length];
      im = new[length];
      foreach (re[n]) begin
        re[n] = 0;
        im[n] = 0;
      end
    endfunction
  endclass

  // Shape of one engine and the stimulus it takes
  class fft_shape;
    string name;
    int unsigned length;
    int unsigned bits;
    bit inverse;
    int unsigned in_width;
    int unsigned out_width;
    int unsigned frac_bits;
    int unsigned in_frac;
    int unsigned latency;
    // Largest part and largest magnitude of a sample
    longint part_max;
    real magnitude_max;

    function new(string name, int unsigned length, bit inverse, int unsigned in_width,
                 int unsigned out_width, int unsigned frac_bits, int unsigned latency);
      this.name = name;
      this.length = length;
      this.bits = $clog2(length);
      this.inverse = inverse;
      this.in_width = in_width;
      this.out_width = out_width;
      this.frac_bits = frac_bits;
      this.in_frac = inverse ? frac_bits : 0;
      this.latency = latency;
      part_max = (longint'(1) << (in_width - 1)) - 1;
      // The inverse engine takes the compressor's products, which stay a quarter below its input range
      magnitude_max = inverse ? $pow(2.0, real'(in_width) - 2.0) :
          Sqrt2 * $pow(2.0, real'(in_width) - 1.0);
    endfunction

    // Element of the transform that the output stream carries at position a
    function int unsigned out_index(int unsigned a);
      return inverse ? a : bit_reverse(a, bits);
    endfunction

    // Element of the block that the input stream carries at position a
    function int unsigned in_index(int unsigned a);
      return inverse ? bit_reverse(a, bits) : a;
    endfunction
  endclass

  // Stimulus blocks
  class fft_stimulus;
    fft_shape shape;
    jd_bench_rng rng;

    function new(fft_shape shape, jd_bench_rng rng);
      this.shape = shape;
      this.rng   = rng;
    endfunction

    function longint clamp(longint value);
      if (value > shape.part_max) return shape.part_max;
      if (value < -shape.part_max - 1) return -shape.part_max - 1;
      return value;
    endfunction

    // A full-scale sample of random phase
    function void random_point(output longint re, output longint im);
      real angle = TwoPi * rng.uniform();
      real radius = shape.inverse ? shape.magnitude_max - 1.0 : real'(shape.part_max);
      re = clamp(longint'($floor(radius * $cos(angle) + 0.5)));
      im = clamp(longint'($floor(radius * $sin(angle) + 0.5)));
    endfunction

    function fft_block impulse(int unsigned position, int unsigned gap);
      fft_block block = new("impulse", shape.length, gap);
      if (shape.inverse) begin
        random_point(block.re[position], block.im[position]);
      end else begin
        // Full-scale corners, the most negative code included
        block.re[position] = rng.below(2) ? shape.part_max : -shape.part_max - 1;
        block.im[position] = rng.below(2) ? shape.part_max : -shape.part_max - 1;
      end
      return block;
    endfunction

    // Tone at frequency bin plus a fraction, of full amplitude
    function fft_block tone(real frequency, int unsigned gap);
      fft_block block = new("tone", shape.length, gap);
      real phase = TwoPi * rng.uniform();
      real radius = shape.inverse ? shape.magnitude_max - 1.0 : real'(shape.part_max);
      foreach (block.re[n]) begin
        real angle = phase + TwoPi * frequency * n / shape.length;
        block.re[n] = clamp(longint'($floor(radius * $cos(angle) + 0.5)));
        block.im[n] = clamp(longint'($floor(radius * $sin(angle) + 0.5)));
      end
      return block;
    endfunction

    // Parts uniform over the input word forward, samples uniform over the disc of the largest
    // magnitude inverse
    function fft_block full_random(int unsigned gap);
      fft_block block = new("random", shape.length, gap);
      longint   radius = longint'(shape.magnitude_max) - 1;
      foreach (block.re[n]) begin
        if (shape.inverse) begin
          do begin
            block.re[n] = rng.span(-radius, radius);
            block.im[n] = rng.span(-radius, radius);
          end while (real'(block.re[n]) ** 2 + real'(block.im[n]) ** 2 > real'(radius) ** 2);
        end else begin
          block.re[n] = rng.span(-shape.part_max - 1, shape.part_max);
          block.im[n] = rng.span(-shape.part_max - 1, shape.part_max);
        end
      end
      return block;
    endfunction

    // Samples whose terms of output bin all add up in its real part, which drives the words to
    // their largest values
    function fft_block aligned(int unsigned bin, int unsigned gap);
      fft_block block = new("aligned", shape.length, gap);
      real radius = shape.magnitude_max - 1.0;
      foreach (block.re[n]) begin
        real angle = TwoPi * real'((longint'(bin) * n) % shape.length) / shape.length;
        if (shape.inverse) begin
          block.re[n] = clamp(longint'($floor(radius * $cos(angle) + 0.5)));
          block.im[n] = clamp(longint'($floor(-radius * $sin(angle) + 0.5)));
        end else begin
          block.re[n] = ($cos(angle) >= 0.0) ? shape.part_max : -shape.part_max - 1;
          block.im[n] = ($sin(angle) >= 0.0) ? shape.part_max : -shape.part_max - 1;
        end
      end
      return block;
    endfunction

    // The same sample throughout, with the largest parts of the given signs
    function fft_block constant(bit negative_re, bit negative_im, int unsigned gap);
      fft_block block = new("constant", shape.length, gap);
      longint corner = shape.inverse ? longint'($floor(
          shape.magnitude_max / Sqrt2
      )) - 1 : shape.part_max;
      foreach (block.re[n]) begin
        block.re[n] = negative_re ? -corner - (shape.inverse ? 0 : 1) : corner;
        block.im[n] = negative_im ? -corner - (shape.inverse ? 0 : 1) : corner;
      end
      return block;
    endfunction
  endclass

  // Exact transform in real arithmetic and the error budget
  class fft_reference;
    fft_shape shape;
    real cos_table[];
    real sin_table[];
    int unsigned rotations;
    real rounding_bound;

    function new(fft_shape shape);
      int unsigned period;
      this.shape = shape;
      cos_table  = new[shape.length];
      sin_table  = new[shape.length];
      foreach (cos_table[k]) begin
        cos_table[k] = $cos(TwoPi * k / shape.length);
        sin_table[k] = $sin(TwoPi * k / shape.length);
      end

      // A rounding after the rotation of period M reaches an output through M / 4 samples
      rotations = shape.bits / 2 - 1;
      rounding_bound = 0.0;
      period = shape.length;
      for (int r = 0; r < rotations; r++) begin
        rounding_bound += (period / 4) * Sqrt2 * $pow(2.0, -real'(shape.frac_bits) - 1.0);
        period /= 4;
      end
    endfunction

    // Exact transform of the block, in units of the input
    function void transform(fft_block block, output real out_re[], output real out_im[]);
      int unsigned used[$];
      real scale = $pow(2.0, -real'(shape.in_frac));
      out_re = new[shape.length];
      out_im = new[shape.length];
      foreach (block.re[n]) begin
        if (block.re[n] != 0 || block.im[n] != 0) used.push_back(n);
      end
      for (int unsigned k = 0; k < shape.length; k++) begin
        real sum_re = 0.0;
        real sum_im = 0.0;
        foreach (used[u]) begin
          int unsigned n = used[u];
          int unsigned e = (n * k) % shape.length;
          real c = cos_table[e];
          real s = shape.inverse ? sin_table[e] : -sin_table[e];
          sum_re += real'(block.re[n]) * c - real'(block.im[n]) * s;
          sum_im += real'(block.re[n]) * s + real'(block.im[n]) * c;
        end
        out_re[k] = sum_re * scale;
        out_im[k] = sum_im * scale;
      end
    endfunction

    // Worst-case error of every output part
    function real bound(fft_block block);
      real magnitude_sum = 0.0;
      real scale = $pow(2.0, -real'(shape.in_frac));
      foreach (block.re[n]) begin
        magnitude_sum += $sqrt(real'(block.re[n]) ** 2 + real'(block.im[n]) ** 2) * scale;
      end
      return BoundSlack * (rounding_bound + rotations * TwiddleError * magnitude_sum);
    endfunction
  endclass

  // Error figures of one engine
  class fft_stats;
    int unsigned blocks;
    int unsigned errors;
    longint unsigned parts;
    real error_max;
    real ratio_max;
    real square_sum;
    real bound_min;

    function new();
      bound_min = 1.0e30;
    endfunction

    function void add(real error, real bound);
      real size = (error < 0.0) ? -error : error;
      parts++;
      square_sum += error * error;
      if (size > error_max) error_max = size;
      if (size / bound > ratio_max) ratio_max = size / bound;
      if (bound < bound_min) bound_min = bound;
    endfunction

    function real rms();
      return (parts > 0) ? $sqrt(square_sum / parts) : 0.0;
    endfunction
  endclass

endpackage
