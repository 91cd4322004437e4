// FFT radix-2 delay-feedback stage

`ifndef SYNTHESIS
`define JD_PC_FFT_STAGE_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_FFT_STAGE_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_fft_stage #(
    parameter int unsigned Delay = 1,
    parameter int unsigned InWidth = 16,
    parameter bit Rotate = 1'b0,
    parameter int unsigned RotateBit = 0,
    parameter bit Inverse = 1'b0,
    localparam int unsigned OutWidth = InWidth + 1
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

  localparam int unsigned AddLatency = jd_pc_pkg::fft_add_latency(OutWidth);
  localparam int unsigned LineDepth = Delay - AddLatency;
  localparam int unsigned PhaseBit = $clog2(Delay);
  localparam int unsigned CountWidth = PhaseBit + 2;
  localparam logic [CountWidth-1:0] MarkCount = CountWidth'(Delay);
  localparam int unsigned LowWidth = OutWidth / 2;
  localparam int unsigned HighWidth = OutWidth - LowWidth;

  if (Delay == 0 || (Delay & (Delay - 1)) != 0 || Delay < AddLatency) begin : g_delay_check
    $error("jd_pc_fft_stage: Delay %0d must be a power of 2 of at least %0d", Delay, AddLatency);
  end
  if (Rotate && RotateBit >= CountWidth) begin : g_rotate_check
    $error("jd_pc_fft_stage: RotateBit %0d is past the counter", RotateBit);
  end

  typedef logic signed [OutWidth-1:0] word_t;

  // One adder operand of a part and whether it is subtracted
  typedef struct packed {
    word_t value;
    logic  invert;
  } operand_t;

  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] next_q;
  logic mark_q;
  logic primed_q;
  logic butterfly;
  logic turn;

  word_t line_re;
  word_t line_im;
  word_t in_re;
  word_t in_im;

  operand_t sum_re;
  operand_t sum_im;
  operand_t diff_re;
  operand_t diff_im;
  word_t base;
  word_t base_re;
  word_t base_im;
  word_t add_a[4];
  word_t add_b[4];
  logic add_carry[4];

  word_t out_re_q;
  word_t out_im_q;
  word_t fb_re_q;
  word_t fb_im_q;
  logic first_q;

  // Count the position of the incoming sample within its block. The increment is registered
  // ahead, so only a gate stands between first_i and the adders.
  assign count = first_i ? '0 : next_q;
  assign butterfly = count[PhaseBit];
  assign turn = Rotate && butterfly && count[RotateBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q   <= '0;
      mark_q   <= 1'b0;
      primed_q <= 1'b0;
      first_q  <= 1'b0;
    end else if (en_i) begin
      next_q <= count + 1'b1;
      if (first_i) begin
        mark_q <= 1'b1;
      end else if (count == MarkCount) begin
        mark_q <= 1'b0;
      end
      if (mark_q && count == MarkCount) begin
        primed_q <= 1'b1;
      end
      first_q <= mark_q && !first_i && count == MarkCount;
    end
  end

  assign in_re = word_t'(re_i);
  assign in_im = word_t'(im_i);

  // Pick the adder operands. The sum adds the rotated input to the line, the difference subtracts
  // it. In the fill half the sum passes the line out and the difference passes the input in.
  always_comb begin
    base = butterfly ? '1 : '0;
    base_re = line_re & base;
    base_im = line_im & base;
    if (!butterfly) begin
      sum_re  = '{value: '0, invert: 1'b0};
      sum_im  = '{value: '0, invert: 1'b0};
      diff_re = '{value: in_re, invert: 1'b0};
      diff_im = '{value: in_im, invert: 1'b0};
    end else if (!turn) begin
      sum_re  = '{value: in_re, invert: 1'b0};
      sum_im  = '{value: in_im, invert: 1'b0};
      diff_re = '{value: in_re, invert: 1'b1};
      diff_im = '{value: in_im, invert: 1'b1};
    end else begin
      // Multiply by -j forward, by +j inverse
      sum_re  = '{value: in_im, invert: Inverse};
      sum_im  = '{value: in_re, invert: !Inverse};
      diff_re = '{value: in_im, invert: !Inverse};
      diff_im = '{value: in_re, invert: Inverse};
    end
  end

  // Gather the four adds: the two parts of the sum and of the difference
  always_comb begin
    add_a[0] = line_re;
    add_a[1] = line_im;
    add_a[2] = base_re;
    add_a[3] = base_im;
    add_b[0] = sum_re.value ^ {OutWidth{sum_re.invert}};
    add_b[1] = sum_im.value ^ {OutWidth{sum_im.invert}};
    add_b[2] = diff_re.value ^ {OutWidth{diff_re.invert}};
    add_b[3] = diff_im.value ^ {OutWidth{diff_im.invert}};
    add_carry[0] = sum_re.invert;
    add_carry[1] = sum_im.invert;
    add_carry[2] = diff_re.invert;
    add_carry[3] = diff_im.invert;
  end

  // Each add takes its carry in beside a low bit of 1, so it stays one adder. The adds sit in the
  // enabled branch, so that a held stage also costs no simulation time.
  if (AddLatency == 1) begin : g_add
    function automatic word_t add(input word_t a, input word_t b, input logic carry);
      // The low bit only takes the carry in
      /* verilator lint_off UNUSEDSIGNAL */
      logic [OutWidth:0] sum;
      /* verilator lint_on UNUSEDSIGNAL */
      sum = {a, 1'b1} + {b, carry};
      return sum[OutWidth:1];
    endfunction

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        out_re_q <= add(add_a[0], add_b[0], add_carry[0]);
        out_im_q <= add(add_a[1], add_b[1], add_carry[1]);
        fb_re_q  <= add(add_a[2], add_b[2], add_carry[2]);
        fb_im_q  <= add(add_a[3], add_b[3], add_carry[3]);
      end
    end

  end else begin : g_split_add
    // Add the low halves first and carry into the high halves a cycle later
    logic [LowWidth+1:0] low[4];
    logic [HighWidth:0] high[4];
    logic [LowWidth-1:0] low_q[4];
    logic low_carry_q[4];
    logic [HighWidth-1:0] high_a_q[4];
    logic [HighWidth-1:0] high_b_q[4];

    always_comb begin
      for (int k = 0; k < 4; k++) begin
        low[k] = {1'b0, add_a[k][LowWidth-1:0], 1'b1}
            + {1'b0, add_b[k][LowWidth-1:0], add_carry[k]};
        high[k] = {high_a_q[k], 1'b1} + {high_b_q[k], low_carry_q[k]};
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        for (int k = 0; k < 4; k++) begin
          low_q[k] <= low[k][LowWidth:1];
          low_carry_q[k] <= low[k][LowWidth+1];
          high_a_q[k] <= add_a[k][OutWidth-1:LowWidth];
          high_b_q[k] <= add_b[k][OutWidth-1:LowWidth];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        out_re_q <= {high[0][HighWidth:1], low_q[0]};
        out_im_q <= {high[1][HighWidth:1], low_q[1]};
        fb_re_q  <= {high[2][HighWidth:1], low_q[2]};
        fb_im_q  <= {high[3][HighWidth:1], low_q[3]};
      end
    end
  end

  // Close the feedback loop through the delay line
  if (LineDepth == 0) begin : g_no_line
    assign line_re = fb_re_q;
    assign line_im = fb_im_q;
  end else begin : g_line
    jd_pc_delay #(
        .Depth(LineDepth),
        .Width(2 * OutWidth)
    ) u_line (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en_i),
        .data_i({fb_re_q, fb_im_q}),
        .data_o({line_re, line_im})
    );
  end

  // Delay the block marker with the data when the adder is split
  if (AddLatency == 1) begin : g_mark
    assign first_o = first_q;
  end else begin : g_mark_split
    logic first_late_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_late_q <= 1'b0;
      end else if (en_i) begin
        first_late_q <= first_q;
      end
    end

    assign first_o = first_late_q;
  end

  assign re_o = out_re_q;
  assign im_o = out_im_q;

  // Check that blocks do not overlap
  `JD_PC_FFT_STAGE_ASSERT(no_first_in_block_a, first_i |-> !mark_q)

  // The line hands back in the butterfly half the inputs of the fill half, so they fit InWidth.
  // Before the first block has filled the line it holds whatever the RAM held at power-up.
  `JD_PC_FFT_STAGE_ASSERT(line_in_range_a, primed_q && butterfly |-> line_re == word_t'($signed
                                           (line_re[InWidth-1:0])) && line_im == word_t'($signed
                                           (line_im[InWidth-1:0])))

  // Check that a disabled stage holds still
  `JD_PC_FFT_STAGE_ASSERT(held_a, !en_i |=> $stable({next_q, mark_q, primed_q, first_q, first_o,
                                                     out_re_q, out_im_q, fb_re_q, fb_im_q}))

`ifndef SYNTHESIS
  // Count the cycles since the engine last started. A block's outputs use only words that entered
  // the line after its own first sample, so none may be due before the line has filled once.
  int unsigned since_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start <= 0;
    end else if (!en_i) begin
      since_start <= 0;
    end else if (since_start < Delay) begin
      since_start <= since_start + 1;
    end
  end

  `JD_PC_FFT_STAGE_ASSERT(
      line_filled_a, en_i && mark_q && !first_i && count == MarkCount |-> since_start >= Delay)
`endif

endmodule
// verilator lint_on SYNCASYNCNET

`undef JD_PC_FFT_STAGE_ASSERT
