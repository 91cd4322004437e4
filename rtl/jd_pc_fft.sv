// Streaming radix-2^2 FFT engine

`ifndef SYNTHESIS
`define JD_PC_FFT_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_FFT_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_fft
  import jd_pc_pkg::*;
#(
    parameter int unsigned Length = 1024,
    parameter bit Inverse = 1'b0,
    parameter int unsigned InWidth = 15,
    parameter int unsigned OutWidth = 32,
    parameter int unsigned FracBits = 6
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic                       first_i,
    input  logic signed [ InWidth-1:0] re_i,
    input  logic signed [ InWidth-1:0] im_i,
    output logic                       valid_o,
    output logic                       first_o,
    output logic signed [OutWidth-1:0] re_o,
    output logic signed [OutWidth-1:0] im_o
);

  // Part width after a number of radix-2 stages
  function automatic int unsigned width_after(int unsigned stages);
    return fft_width(Length, Inverse, InWidth, OutWidth, FracBits, stages);
  endfunction

  localparam int unsigned Stages = $clog2(Length);
  localparam int unsigned Pairs = Stages / 2;
  localparam int unsigned InFrac = fft_in_frac(Inverse, FracBits);
  localparam int unsigned Latency = fft_latency_of(Length, Inverse, InWidth, OutWidth, FracBits);
  localparam int unsigned LastWidth = width_after(Stages);
  localparam int unsigned RotatedWidth = width_after(3) - 1;
  localparam int unsigned MaxWidth = OutWidth + 1;
  localparam int unsigned LeftWidth = Stages;
  localparam int unsigned RunWidth = $clog2(Latency + 1);

  if (Length < 16 || Length > TwMaxLength || (1 << Stages) != Length || Stages % 2 != 0)
  begin : g_length_check
    $error("jd_pc_fft: Length %0d must be a power of 4 from 16 to %0d", Length, TwMaxLength);
  end
  if (LastWidth > OutWidth) begin : g_width_check
    $error("jd_pc_fft: the output needs %0d bits", LastWidth);
  end

  // Words between the units, one bit wider than the output so that no cast is a plain copy
  logic first[Stages+Pairs];
  logic signed [MaxWidth-1:0] re[Stages+Pairs];
  logic signed [MaxWidth-1:0] im[Stages+Pairs];

  logic in_first_q;
  logic signed [InWidth-1:0] in_re_q;
  logic signed [InWidth-1:0] in_im_q;
  logic [LeftWidth-1:0] left_q;
  logic signed [LastWidth-1:0] last_re;
  logic signed [LastWidth-1:0] last_im;
  logic [RunWidth-1:0] run_q;
  logic run;

  // Run from a block's first sample until its last output has left, and hold still otherwise.
  // Every block's outputs depend on its own samples alone, so a held engine is empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (valid_i) begin
      run_q <= RunWidth'(Latency);
    end else if (run_q != '0) begin
      run_q <= run_q - 1'b1;
    end
  end

  assign run = valid_i || run_q != '0;

  // Register the input and clear it between blocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_first_q <= 1'b0;
      in_re_q    <= '0;
      in_im_q    <= '0;
    end else if (run) begin
      in_first_q <= valid_i && first_i;
      in_re_q    <= valid_i ? re_i : '0;
      in_im_q    <= valid_i ? im_i : '0;
    end
  end

  // Chain the butterfly stages and the rotations, three units per stage pair. The forward engine
  // rotates after a pair and the inverse one before it, so the inverse count starts at slot 1.
  for (genvar unit = 0; unit < Stages + Pairs - 1; unit++) begin : g_unit
    localparam int unsigned Slot = Inverse ? unit + 1 : unit;
    localparam int unsigned Pair = Slot / 3;
    localparam int unsigned Step = Slot % 3;
    localparam bit IsRotate = Inverse ? (Step == 0) : (Step == 2);
    // Radix-2 stages passed before this unit
    localparam int unsigned Done = 2 * Pair + (Inverse ? ((Step == 0) ? 0 : Step - 1)
        : ((Step == 2) ? 2 : Step));
    localparam int unsigned PlainWidth = width_after(Done);
    // The stage right after the first rotation takes the rotation's wider word
    localparam int unsigned UnitInWidth = (Done == 2 && !IsRotate) ? RotatedWidth : PlainWidth;

    logic unit_first;
    logic signed [UnitInWidth-1:0] unit_re;
    logic signed [UnitInWidth-1:0] unit_im;

    if (unit == 0) begin : g_from_input
      assign unit_first = in_first_q;
      assign unit_re = in_re_q;
      assign unit_im = in_im_q;
    end else begin : g_from_unit
      assign unit_first = first[unit-1];
      assign unit_re = re[unit-1][UnitInWidth-1:0];
      assign unit_im = im[unit-1][UnitInWidth-1:0];
    end

    if (IsRotate) begin : g_rotate
      // Forward rotations follow pair Pair over a period of Length / 4^Pair, inverse ones come
      // before pair Pair with a period of 4^(Pair + 1)
      localparam int unsigned Period = Inverse ? (4 << (2 * Pair)) : (Length >> (2 * Pair));
      localparam int unsigned UnitFrac = (Done > 2) ? FracBits : InFrac;
      localparam int unsigned UnitOutWidth = width_after(Done + 1) - 1;

      logic signed [UnitOutWidth-1:0] rot_re;
      logic signed [UnitOutWidth-1:0] rot_im;

      jd_pc_fft_rotate #(
          .Length  (Length),
          .Period  (Period),
          .Inverse (Inverse),
          .InWidth (UnitInWidth),
          .OutWidth(UnitOutWidth),
          .Shift   (UnitFrac + TwFrac - FracBits)
      ) u_rotate (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (run),
          .first_i(unit_first),
          .re_i   (unit_re),
          .im_i   (unit_im),
          .first_o(first[unit]),
          .re_o   (rot_re),
          .im_o   (rot_im)
      );

      assign re[unit] = MaxWidth'(rot_re);
      assign im[unit] = MaxWidth'(rot_im);

    end else begin : g_stage
      // Forward delays halve from Length / 2, inverse ones double from 1
      localparam int unsigned Delay = Inverse ? (1 << Done) : (Length >> (Done + 1));
      // The second stage of a pair turns its last quarter by -j forward and +j inverse
      localparam bit SecondOfPair = (Done % 2) == 1;
      localparam int unsigned RotateBit = Inverse ? $clog2(Delay) - 1 : $clog2(Delay) + 1;

      logic signed [UnitInWidth:0] stage_re;
      logic signed [UnitInWidth:0] stage_im;

      jd_pc_fft_stage #(
          .Delay    (Delay),
          .InWidth  (UnitInWidth),
          .Rotate   (SecondOfPair),
          .RotateBit(SecondOfPair ? RotateBit : 0),
          .Inverse  (Inverse)
      ) u_stage (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (run),
          .first_i(unit_first),
          .re_i   (unit_re),
          .im_i   (unit_im),
          .first_o(first[unit]),
          .re_o   (stage_re),
          .im_o   (stage_im)
      );

      assign re[unit] = MaxWidth'(stage_re);
      assign im[unit] = MaxWidth'(stage_im);
    end
  end

  assign last_re = re[Stages+Pairs-2][LastWidth-1:0];
  assign last_im = im[Stages+Pairs-2][LastWidth-1:0];

  // Hold valid for the block's length after its first output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else if (run && first[Stages+Pairs-2]) begin
      left_q <= LeftWidth'(Length - 1);
    end else if (run && left_q != '0) begin
      left_q <= left_q - 1'b1;
    end
  end

  assign first_o = first[Stages+Pairs-2];
  assign valid_o = first_o || left_q != '0;

  // Extend the last stage's word to the port
  if (LastWidth == OutWidth) begin : g_out
    assign re_o = last_re;
    assign im_o = last_im;
  end else begin : g_out_extend
    assign re_o = {{(OutWidth - LastWidth) {last_re[LastWidth-1]}}, last_re};
    assign im_o = {{(OutWidth - LastWidth) {last_im[LastWidth-1]}}, last_im};
  end

  // Check the block framing
  `JD_PC_FFT_ASSERT(first_with_valid_a, first_i |-> valid_i)
  `JD_PC_FFT_ASSERT(block_length_a, valid_i && first_i |-> valid_i [* Length])
  `JD_PC_FFT_ASSERT(block_start_a, valid_i && !$past(valid_i) |-> first_i)
  `JD_PC_FFT_ASSERT(block_whole_a, first_i |=> !first_i [* (Length - 1)] ##1 (first_i || !valid_i))

  // Check the latency and that blocks leave whole
  `JD_PC_FFT_ASSERT(latency_a, valid_i && first_i |-> ##Latency first_o)
  `JD_PC_FFT_ASSERT(output_length_a, first_o |=> !first_o [* (Length - 1)])

  // Check that the engine holds only while empty
  `JD_PC_FFT_ASSERT(held_empty_a, !run |-> !valid_o && left_q == '0)
  `JD_PC_FFT_ASSERT(held_a, !run |=> $stable({in_first_q, in_re_q, in_im_q, left_q}))

endmodule
// verilator lint_on SYNCASYNCNET

`undef JD_PC_FFT_ASSERT
