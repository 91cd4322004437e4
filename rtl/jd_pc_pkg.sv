// Pulse compressor widths and latencies

package jd_pc_pkg;

  // Forward engine words
  localparam int unsigned FwdInWidth = 15;
  localparam int unsigned FwdOutWidth = 32;
  localparam int unsigned FwdFrac = 6;

  // Inverse engine words
  localparam int unsigned InvInWidth = 36;
  localparam int unsigned InvOutWidth = 46;
  localparam int unsigned InvFrac = 12;

  // Twiddles
  localparam int unsigned TwWidth = 24;
  localparam int unsigned TwFrac = 22;
  localparam int unsigned TwMaxLength = 1024;

  // Engine pipeline. A butterfly wider than SplitWidth adds over two cycles. The inverse
  // engine's first butterfly closes its loop through one sample, which leaves no cycle for a
  // split add, so its 37-bit word still adds in one cycle.
  localparam int unsigned SplitWidth = 37;
  localparam int unsigned FetchLatency = 2;
  localparam int unsigned CmulLatency = 3;
  localparam int unsigned RotateLatency = FetchLatency + CmulLatency;
  localparam int unsigned InputLatency = 1;

  // Fraction bits of an engine's input, integer for the forward direction
  function automatic int unsigned fft_in_frac(bit inverse, int unsigned frac_bits);
    return inverse ? frac_bits : 0;
  endfunction

  // One bit for the first rotation when the output word leaves room for it
  function automatic int unsigned fft_rotate_bit(int unsigned length, bit inverse,
                                                 int unsigned in_width, int unsigned out_width,
                                                 int unsigned frac_bits);
    int unsigned plain;
    plain = in_width + unsigned'($clog2(length)) + frac_bits - fft_in_frac(inverse, frac_bits);
    return (out_width > plain) ? 1 : 0;
  endfunction

  // Part width after radix-2 stage `stage`, counted from 1
  function automatic int unsigned fft_width(int unsigned length, bit inverse, int unsigned in_width,
                                            int unsigned out_width, int unsigned frac_bits,
                                            int unsigned stage);
    int unsigned width;
    width = in_width + stage;
    if (stage > 2) begin
      width = width + frac_bits - fft_in_frac(inverse, frac_bits) +
          fft_rotate_bit(length, inverse, in_width, out_width, frac_bits);
    end
    return width;
  endfunction

  // Butterfly pipeline depth, two cycles when the add is split
  function automatic int unsigned fft_add_latency(int unsigned width);
    return (width > SplitWidth) ? 2 : 1;
  endfunction

  function automatic int unsigned fft_latency_of(int unsigned length, bit inverse,
                                                 int unsigned in_width, int unsigned out_width,
                                                 int unsigned frac_bits);
    int unsigned stages;
    int unsigned latency;
    stages  = unsigned'($clog2(length));
    latency = InputLatency + length - 1 + (stages / 2 - 1) * RotateLatency;
    for (int unsigned stage = 1; stage <= stages; stage++) begin
      latency += fft_add_latency(fft_width(length, inverse, in_width, out_width, frac_bits, stage));
    end
    return latency;
  endfunction

  // Latency of the compressor's engines at another length
  function automatic int unsigned fwd_latency(int unsigned length);
    return fft_latency_of(length, 1'b0, FwdInWidth, FwdOutWidth, FwdFrac);
  endfunction

  function automatic int unsigned inv_latency(int unsigned length);
    return fft_latency_of(length, 1'b1, InvInWidth, InvOutWidth, InvFrac);
  endfunction

  localparam int unsigned FwdLatency = fwd_latency(jd_pkg::CompLength);
  localparam int unsigned InvLatency = inv_latency(jd_pkg::CompLength);

endpackage
