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
  localparam int unsigned Rows = TwWidth + 1;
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

  function automatic int unsigned rows_after(input int unsigned level);
    int unsigned count;
    count = Rows;
    for (int step = 0; step < level; step++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned count;
    int unsigned level;
    count = Rows;
    level = 0;
    while (count > 2) begin
      count = count - count / 3;
      level++;
    end
    return level;
  endfunction

  localparam int unsigned Levels = level_count();

  // Products: re cos, im sin, im cos, re sin. The second of each pair is subtracted forward for
  // the imaginary part and inverse for the real part.
  localparam int unsigned Products = 4;
  localparam bit NegateRe = Inverse;
  localparam bit NegateIm = !Inverse;

  // Sign correction of each row, with half an output LSB for the rounding and the two that turn
  // an inverted carry-save pair into its negative
  localparam logic [PWidth-1:0] TopBit = {1'b1, {(PWidth - 1) {1'b0}}};
  localparam logic [PWidth-1:0] Correction = TopBit + (TopBit >> TwWidth) + (TopBit >> InWidth);
  localparam logic [PWidth-1:0] Half = PWidth'(1) << (Shift - 1);
  localparam logic [PWidth-1:0] ExtraRe = Half + (NegateRe ? PWidth'(2) : '0);
  localparam logic [PWidth-1:0] ExtraIm = Half + (NegateIm ? PWidth'(2) : '0);

  logic signed [InWidth-1:0] data[Products];
  logic signed [TwWidth-1:0] coef[Products];
  logic [PWidth-1:0] extra[Products];
  logic [PWidth-1:0] row[Products][Levels+1][Rows];
  logic [PWidth-1:0] sum_q[Products];
  logic [PWidth-1:0] carry_q[Products];

  logic [PWidth-1:0] merge[2][4];
  logic [PWidth-1:0] first_sum[2];
  logic [PWidth-1:0] first_carry[2];
  logic [PWidth-1:0] pair[2][2];
  logic [LowBits:0] low[2];
  logic [LowBits-Shift-1:0] low_q[2];
  logic carry_low_q[2];
  logic [HighBits-1:0] high_sum_q[2];
  logic [HighBits-1:0] high_carry_q[2];
  logic [HighBits:0] high[2];
  logic [KeptBits-1:0] kept_q[2];
  logic [2:0] live_q;

  always_comb begin
    data[0]  = re_i;
    coef[0]  = cos_i;
    extra[0] = ExtraRe;
    data[1]  = im_i;
    coef[1]  = sin_i;
    extra[1] = '0;
    data[2]  = im_i;
    coef[2]  = cos_i;
    extra[2] = ExtraIm;
    data[3]  = re_i;
    coef[3]  = sin_i;
    extra[3] = '0;
  end

  // Form the partial products and reduce each product to a carry-save pair, as in jd_dc_mul
  always_comb begin
    for (int p = 0; p < Products; p++) begin
      for (int level = 0; level <= Levels; level++) begin
        for (int k = 0; k < Rows; k++) begin
          row[p][level][k] = '0;
        end
      end
      for (int k = 0; k < TwWidth - 1; k++) begin
        row[p][0][k] = PWidth'({!(data[p][InWidth-1] && coef[p][k]),
                                data[p][InWidth-2:0] & {(InWidth - 1) {coef[p][k]}}}) << k;
      end
      row[p][0][TwWidth-1] = PWidth'({
        data[p][InWidth-1] && coef[p][TwWidth-1],
        ~(data[p][InWidth-2:0] & {(InWidth - 1) {coef[p][TwWidth-1]}})
      }) << (TwWidth - 1);
      row[p][0][TwWidth] = Correction + extra[p];

      for (int level = 0; level < Levels; level++) begin
        for (int group = 0; group < rows_after(level) / 3; group++) begin
          row[p][level+1][2*group] = row[p][level][3*group] ^ row[p][level][3*group+1]
              ^ row[p][level][3*group+2];
          row[p][level+1][2*group+1] = ((row[p][level][3*group] & row[p][level][3*group+1])
              | (row[p][level][3*group] & row[p][level][3*group+2])
              | (row[p][level][3*group+1] & row[p][level][3*group+2])) << 1;
        end
        for (int k = 3 * (rows_after(level) / 3); k < rows_after(level); k++) begin
          row[p][level+1][k-rows_after(level)/3] = row[p][level][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Products; p++) begin
      sum_q[p]   <= row[p][Levels][0];
      carry_q[p] <= row[p][Levels][1];
    end
  end

  // Merge each part's two pairs, inverting the subtracted one
  always_comb begin
    merge[0][0] = sum_q[0];
    merge[0][1] = carry_q[0];
    merge[0][2] = NegateRe ? ~sum_q[1] : sum_q[1];
    merge[0][3] = NegateRe ? ~carry_q[1] : carry_q[1];
    merge[1][0] = sum_q[2];
    merge[1][1] = carry_q[2];
    merge[1][2] = NegateIm ? ~sum_q[3] : sum_q[3];
    merge[1][3] = NegateIm ? ~carry_q[3] : carry_q[3];
    for (int part = 0; part < 2; part++) begin
      first_sum[part] = merge[part][0] ^ merge[part][1] ^ merge[part][2];
      first_carry[part] = ((merge[part][0] & merge[part][1]) | (merge[part][0] & merge[part][2])
          | (merge[part][1] & merge[part][2])) << 1;
      pair[part][0] = first_sum[part] ^ first_carry[part] ^ merge[part][3];
      pair[part][1] = ((first_sum[part] & first_carry[part]) | (first_sum[part] & merge[part][3])
          | (first_carry[part] & merge[part][3])) << 1;
      low[part] = {1'b0, pair[part][0][LowBits-1:0]} + {1'b0, pair[part][1][LowBits-1:0]};
    end
  end

  // Add the low bits and carry into the high bits a cycle later
  always_ff @(posedge clk_i) begin
    for (int part = 0; part < 2; part++) begin
      low_q[part] <= low[part][LowBits-1:Shift];
      carry_low_q[part] <= low[part][LowBits];
      high_sum_q[part] <= pair[part][0][PWidth-1:LowBits];
      high_carry_q[part] <= pair[part][1][PWidth-1:LowBits];
    end
  end

  // Take the carry in beside a low bit of 1, so the high add stays one adder
  always_comb begin
    for (int part = 0; part < 2; part++) begin
      high[part] = {high_sum_q[part], 1'b1} + {high_carry_q[part], carry_low_q[part]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < 2; part++) begin
      kept_q[part] <= {high[part][HighBits:1], low_q[part]};
    end
  end

  assign re_o = kept_q[0][OutWidth-1:0];
  assign im_o = kept_q[1][OutWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[1:0], live_i};
    end
  end

  // Check that the rounded product of a block sample fits the output word
  `JD_PC_CMUL_ASSERT(re_in_range_a, live_q[2] |-> $signed(kept_q[0]) == KeptBits'($signed(re_o)))
  `JD_PC_CMUL_ASSERT(im_in_range_a, live_q[2] |-> $signed(kept_q[1]) == KeptBits'($signed(im_o)))

endmodule
// verilator lint_on SYNCASYNCNET

`undef JD_PC_CMUL_ASSERT
