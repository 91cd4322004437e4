// FFT twiddle rotation between stage pairs

`ifndef SYNTHESIS
`define JD_PC_FFT_ROTATE_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_FFT_ROTATE_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_fft_rotate #(
    parameter int unsigned Length = 1024,
    parameter int unsigned Period = 1024,
    parameter bit Inverse = 1'b0,
    parameter int unsigned InWidth = 17,
    parameter int unsigned OutWidth = 24,
    parameter int unsigned Shift = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       en_i,
    input  logic                       first_i,
    input  logic signed [ InWidth-1:0] re_i,
    input  logic signed [ InWidth-1:0] im_i,
    output logic                       first_o,
    output logic signed [OutWidth-1:0] re_o,
    output logic signed [OutWidth-1:0] im_o
);

  localparam int unsigned TwWidth = jd_pc_pkg::TwWidth;
  localparam int unsigned FetchLatency = jd_pc_pkg::FetchLatency;
  localparam int unsigned Latency = jd_pc_pkg::RotateLatency;
  localparam int unsigned PosWidth = $clog2(Period);
  localparam int unsigned LeftWidth = $clog2(Length);

  // The exponent and the twiddle registers make up the fetch
  if (FetchLatency != 2) begin : g_fetch_check
    $error("jd_pc_fft_rotate: the twiddle fetch takes 2 cycles, not %0d", FetchLatency);
  end

  logic [PosWidth-1:0] pos;
  logic [PosWidth-1:0] next_q;
  logic [1:0] quarter;
  logic [PosWidth-1:0] exponent;
  logic [PosWidth-1:0] exponent_q;
  logic signed [TwWidth-1:0] cos;
  logic signed [TwWidth-1:0] sin;
  logic signed [TwWidth-1:0] cos_q;
  logic signed [TwWidth-1:0] sin_q;
  logic signed [InWidth-1:0] re_q[FetchLatency];
  logic signed [InWidth-1:0] im_q[FetchLatency];
  logic [Latency-1:0] first_q;
  logic [LeftWidth-1:0] left_q;
  logic live;
  logic [FetchLatency-1:0] live_q;

  // Step the exponent by the bit-reversed quarter, so it is n * rev(q) at offset n of quarter q
  assign pos = first_i ? '0 : next_q;
  assign quarter = pos[PosWidth-1-:2];
  assign exponent = (pos[PosWidth-3:0] == '0) ? '0
      : exponent_q + PosWidth'({quarter[0], quarter[1]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q     <= '0;
      exponent_q <= '0;
      first_q    <= '0;
    end else if (en_i) begin
      next_q     <= pos + 1'b1;
      exponent_q <= exponent;
      first_q    <= {first_q[Latency-2:0], first_i};
    end
  end

  jd_pc_twiddle #(
      .Period(Period)
  ) u_twiddle (
      .index_i(exponent_q),
      .cos_o  (cos),
      .sin_o  (sin)
  );

  // Wait for the twiddle
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      cos_q   <= cos;
      sin_q   <= sin;
      re_q[0] <= re_i;
      im_q[0] <= im_i;
      for (int k = 1; k < FetchLatency; k++) begin
        re_q[k] <= re_q[k-1];
        im_q[k] <= im_q[k-1];
      end
    end
  end

  // Mark the samples of a block for the range checks
  assign live = first_i || left_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      live_q <= '0;
    end else if (en_i) begin
      if (first_i) begin
        left_q <= LeftWidth'(Length - 1);
      end else if (left_q != '0) begin
        left_q <= left_q - 1'b1;
      end
      live_q <= {live_q[FetchLatency-2:0], live};
    end
  end

  jd_pc_cmul #(
      .InWidth (InWidth),
      .OutWidth(OutWidth),
      .Shift   (Shift),
      .Inverse (Inverse)
  ) u_cmul (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .live_i(live_q[FetchLatency-1]),
      .re_i  (re_q[FetchLatency-1]),
      .im_i  (im_q[FetchLatency-1]),
      .cos_i (cos_q),
      .sin_i (sin_q),
      .re_o  (re_o),
      .im_o  (im_o)
  );

  assign first_o = first_q[Latency-1];

  // Check that a disabled rotation holds still
  `JD_PC_FFT_ROTATE_ASSERT(held_a, !en_i |=> $stable({next_q, exponent_q, first_q, left_q, live_q,
                                                      cos_q, sin_q}))

endmodule
// verilator lint_on SYNCASYNCNET

`undef JD_PC_FFT_ROTATE_ASSERT
