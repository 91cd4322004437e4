// Pipelined complex multiplier

`ifndef SYNTHESIS
`define JD_PC_CMUL_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_CMUL_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_cmul #(
    parameter int unsigned InWidth = 24,
    parameter int unsigned OutWidth = 24,
    parameter int unsigned Shift = 22,
    parameter bit Inverse = 1'b0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 en_i,
    input  logic                                 live_i,
    input  logic signed [           InWidth-1:0] re_i,
    input  logic signed [           InWidth-1:0] im_i,
    input  logic signed [jd_pc_pkg::TwWidth-1:0] cos_i,
    input  logic signed [jd_pc_pkg::TwWidth-1:0] sin_i,
    output logic signed [          OutWidth-1:0] re_o,
    output logic signed [          OutWidth-1:0] im_o
);

  localparam int unsigned TwWidth = jd_pc_pkg::TwWidth;
  localparam int unsigned PWidth = InWidth + TwWidth;
  localparam int unsigned LowBits = (PWidth < 32) ? PWidth - 1 : 32;
  localparam int unsigned HighBits = PWidth - LowBits;
  localparam int unsigned KeptBits = PWidth - Shift;

  if (Shift == 0 || Shift >= LowBits || OutWidth > KeptBits) begin : g_width_check
    $error(
        "jd_pc_cmul: Shift %0d and OutWidth %0d do not fit a %0d-bit product",
        Shift,
        OutWidth,
        PWidth
    );
  end

  // Products: re cos, im sin, im cos, re sin. The second of each pair is subtracted forward for
  // the imaginary part and inverse for the real part.
  localparam int unsigned Products = 4;
  localparam bit NegateRe = Inverse;
  localparam bit NegateIm = !Inverse;

  // Add half an output LSB for the rounding and the two that turn an inverted carry-save pair into
  // its negative
  localparam logic [PWidth-1:0] Half = PWidth'(1) << (Shift - 1);
  localparam logic [PWidth-1:0] ExtraRe = Half + (NegateRe ? PWidth'(2) : '0);
  localparam logic [PWidth-1:0] ExtraIm = Half + (NegateIm ? PWidth'(2) : '0);

  typedef logic [PWidth-1:0] word_t;

  // Carry-save pair of one product, and of one part after the merge
  typedef struct packed {
    word_t partial;
    word_t carry;
  } pair_t;

  pair_t product[Products];
  logic [1:0][LowBits-Shift-1:0] low_q;
  logic carry_low_q[2];
  logic [HighBits-1:0] high_sum_q[2];
  logic [HighBits-1:0] high_carry_q[2];
  logic [1:0][KeptBits-1:0] kept_q;
  logic [2:0] live_q;

  // Reduce each product to a carry-save pair
  for (genvar p = 0; p < Products; p++) begin : g_product
    localparam bit TakesIm = (p == 1) || (p == 2);
    localparam bit TakesSin = (p % 2) == 1;
    localparam word_t Extra = (p == 0) ? ExtraRe : ((p == 2) ? ExtraIm : '0);

    jd_dc_mul_csa #(
        .AWidth(InWidth),
        .BWidth(TwWidth),
        .Addend(Extra)
    ) u_csa (
        .clk_i  (clk_i),
        .en_i   (en_i),
        .a_i    (TakesIm ? im_i : re_i),
        .b_i    (TakesSin ? sin_i : cos_i),
        .sum_o  (product[p].partial),
        .carry_o(product[p].carry)
    );
  end

  // Merge a part's two pairs into one, inverting the subtracted pair
  function automatic pair_t merge(input pair_t kept, input pair_t other, input bit negate);
    word_t third;
    word_t fourth;
    word_t first_sum;
    word_t first_carry;
    third = negate ? ~other.partial : other.partial;
    fourth = negate ? ~other.carry : other.carry;
    first_sum = kept.partial ^ kept.carry ^ third;
    first_carry = ((kept.partial & kept.carry) | (kept.partial & third) | (kept.carry & third)) << 1;
    return
    '{
        partial: first_sum ^ first_carry ^ fourth,
        carry: ((first_sum & first_carry) | (first_sum & fourth) | (first_carry & fourth)) << 1
    }
    ;
  endfunction

  // Add the low bits and carry into the high bits a cycle later
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int part = 0; part < 2; part++) begin : merge_part
        pair_t pair;
        logic [LowBits:0] low;
        pair = (part == 0) ? merge(product[0], product[1], NegateRe) :
            merge(product[2], product[3], NegateIm);
        low = {1'b0, pair.partial[LowBits-1:0]} + {1'b0, pair.carry[LowBits-1:0]};
        low_q[part] <= low[LowBits-1:Shift];
        carry_low_q[part] <= low[LowBits];
        high_sum_q[part] <= pair.partial[PWidth-1:LowBits];
        high_carry_q[part] <= pair.carry[PWidth-1:LowBits];
      end
    end
  end

  // Take the carry in beside a low bit of 1, so the high add stays one adder
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int part = 0; part < 2; part++) begin
        // The low bit only takes the carry in
        /* verilator lint_off UNUSEDSIGNAL */
        logic [HighBits:0] high;
        /* verilator lint_on UNUSEDSIGNAL */
        high = {high_sum_q[part], 1'b1} + {high_carry_q[part], carry_low_q[part]};
        kept_q[part] <= {high[HighBits:1], low_q[part]};
      end
    end
  end

  assign re_o = kept_q[0][OutWidth-1:0];
  assign im_o = kept_q[1][OutWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (en_i) begin
      live_q <= {live_q[1:0], live_i};
    end
  end

  // Check that the rounded product of a block sample fits the output word
  `JD_PC_CMUL_ASSERT(re_in_range_a, live_q[2] |-> $signed(kept_q[0]) == KeptBits'($signed(re_o)))
  `JD_PC_CMUL_ASSERT(im_in_range_a, live_q[2] |-> $signed(kept_q[1]) == KeptBits'($signed(im_o)))

  // Check that a disabled multiplier holds still
  `JD_PC_CMUL_ASSERT(held_a, !en_i |=> $stable({live_q, kept_q, low_q}))

endmodule
// verilator lint_on SYNCASYNCNET

`undef JD_PC_CMUL_ASSERT
