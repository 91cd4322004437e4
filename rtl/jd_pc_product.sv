// Spectral product of one channel

`ifndef SYNTHESIS
`define JD_PC_PRODUCT_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_PRODUCT_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_product
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           en_i,
    input  logic                           valid_i,
    input  fwd_word_t                      re_i,
    input  fwd_word_t                      im_i,
    input  h_coef_t                        coef_i,
    input  logic      [CompShiftWidth-1:0] shift_i,
    output inv_in_t                        re_o,
    output inv_in_t                        im_o
);

  // Split each part of X into a signed upper half and an unsigned lower half, so that every
  // multiplier is 17 by 18 bits and its final add stays near 36 bits
  localparam int unsigned HalfWidth = jd_pc_pkg::FwdOutWidth / 2;
  localparam int unsigned OperandWidth = HalfWidth + 1;
  localparam int unsigned ProductWidth = OperandWidth + HCoefWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned FullWidth = SumWidth + HalfWidth;
  localparam int unsigned ScaledWidth = jd_pc_pkg::InvInWidth + 1;
  localparam int unsigned ShiftStages = 4;
  localparam int unsigned ProductShift = unsigned'($clog2(
      CompLength
  )) + jd_pc_pkg::FwdFrac - jd_pc_pkg::InvFrac;
  localparam int unsigned MinShift = 10;
  localparam int unsigned MaxShift = 31;

  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [FullWidth-1:0] full_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;

  // Products of the halves: X real and imaginary, each by H real and imaginary
  operand_t re_high;
  operand_t re_low;
  operand_t im_high;
  operand_t im_low;
  product_t rr_high;
  product_t rr_low;
  product_t ii_high;
  product_t ii_low;
  product_t ri_high;
  product_t ri_low;
  product_t ir_high;
  product_t ir_low;

  assign re_high = OperandWidth'(signed'(re_i[jd_pc_pkg::FwdOutWidth-1:HalfWidth]));
  assign re_low  = {1'b0, re_i[HalfWidth-1:0]};
  assign im_high = OperandWidth'(signed'(im_i[jd_pc_pkg::FwdOutWidth-1:HalfWidth]));
  assign im_low  = {1'b0, im_i[HalfWidth-1:0]};

  // Multiply in carry-save form, then resolve each pair a stage later
  localparam int unsigned Products = 8;

  operand_t operand[Products];
  h_part_t coef[Products];
  product_t product_q[Products];

  always_comb begin
    operand = '{re_high, re_low, im_high, im_low, re_high, re_low, im_high, im_low};
    coef = '{coef_i.i, coef_i.i, coef_i.q, coef_i.q, coef_i.q, coef_i.q, coef_i.i, coef_i.i};
  end

  for (genvar p = 0; p < Products; p++) begin : g_product
    logic [ProductWidth-1:0] sum;
    logic [ProductWidth-1:0] carry;

    jd_dc_mul_csa #(
        .AWidth(OperandWidth),
        .BWidth(HCoefWidth)
    ) u_csa (
        .clk_i  (clk_i),
        .en_i   (en_i),
        .a_i    (operand[p]),
        .b_i    (coef[p]),
        .sum_o  (sum),
        .carry_o(carry)
    );

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        product_q[p] <= sum + carry;
      end
    end
  end

  assign rr_high = product_q[0];
  assign rr_low  = product_q[1];
  assign ii_high = product_q[2];
  assign ii_low  = product_q[3];
  assign ri_high = product_q[4];
  assign ri_low  = product_q[5];
  assign ir_high = product_q[6];
  assign ir_low  = product_q[7];

  // Carry the shift and valid alongside the multipliers
  logic [CompShiftWidth-1:0] shift_q[ShiftStages];
  logic valid_q[ShiftStages+1];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      shift_q[0] <= shift_i;
      for (int stage = 1; stage < ShiftStages; stage++) begin
        shift_q[stage] <= shift_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage <= ShiftStages; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else if (en_i) begin
      valid_q[0] <= valid_i;
      for (int stage = 1; stage <= ShiftStages; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  // Sum the halves of each part
  sum_t re_high_q;
  sum_t re_low_q;
  sum_t im_high_q;
  sum_t im_low_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      re_high_q <= SumWidth'(rr_high) - SumWidth'(ii_high);
      re_low_q  <= SumWidth'(rr_low) - SumWidth'(ii_low);
      im_high_q <= SumWidth'(ri_high) + SumWidth'(ir_high);
      im_low_q  <= SumWidth'(ri_low) + SumWidth'(ir_low);
    end
  end

  // Join the halves, the lower 16 bits pass through
  full_t re_full_q;
  full_t im_full_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      re_full_q <= {re_high_q + SumWidth'(re_low_q >>> HalfWidth), re_low_q[HalfWidth-1:0]};
      im_full_q <= {im_high_q + SumWidth'(im_low_q >>> HalfWidth), im_low_q[HalfWidth-1:0]};
    end
  end

  // Z has 12 fraction bits where the product has 6, so the scale of 2^-(S + 10) is a shift by
  // S + 4. Shift by one less, keeping the floor, then add one half and drop the last bit.
  logic [5:0] amount;
  full_t re_shifted;
  full_t im_shifted;
  scaled_t re_scaled_q;
  scaled_t im_scaled_q;
  inv_in_t re_q;
  inv_in_t im_q;
  logic signed [ScaledWidth:0] re_round;
  logic signed [ScaledWidth:0] im_round;

  assign amount = 6'(shift_q[ShiftStages-1]) + 6'(ProductShift - 1);
  assign re_shifted = re_full_q >>> amount;
  assign im_shifted = im_full_q >>> amount;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      re_scaled_q <= re_shifted[ScaledWidth-1:0];
      im_scaled_q <= im_shifted[ScaledWidth-1:0];
    end
  end

  assign re_round = {re_scaled_q[ScaledWidth-1], re_scaled_q} + 1'b1;
  assign im_round = {im_scaled_q[ScaledWidth-1], im_scaled_q} + 1'b1;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      re_q <= re_round[ScaledWidth-1:1];
      im_q <= im_round[ScaledWidth-1:1];
    end
  end

  assign re_o = re_q;
  assign im_o = im_q;

  // Assertions
  `JD_PC_PRODUCT_ASSERT(
      shift_in_range_a,
      valid_q[ShiftStages-1] |-> amount >= 6'(MinShift + ProductShift - 1) && amount <= 6'(MaxShift + ProductShift - 1))
  `JD_PC_PRODUCT_ASSERT(
      re_scaled_fits_a,
      valid_q[ShiftStages-1] |-> re_shifted == FullWidth'(signed'(re_shifted[ScaledWidth-1:0])))
  `JD_PC_PRODUCT_ASSERT(
      im_scaled_fits_a,
      valid_q[ShiftStages-1] |-> im_shifted == FullWidth'(signed'(im_shifted[ScaledWidth-1:0])))
  `JD_PC_PRODUCT_ASSERT(re_z_fits_a,
                        valid_q[ShiftStages] |-> re_round[ScaledWidth] == re_round[ScaledWidth-1])
  `JD_PC_PRODUCT_ASSERT(im_z_fits_a,
                        valid_q[ShiftStages] |-> im_round[ScaledWidth] == im_round[ScaledWidth-1])

  `JD_PC_PRODUCT_ASSERT(held_a, !en_i |=> $stable({re_high_q, im_high_q, re_full_q, im_full_q,
                                                   re_scaled_q, im_scaled_q, re_q, im_q}))

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_PC_PRODUCT_ASSERT
