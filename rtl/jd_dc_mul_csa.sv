// Carry-save multiplier stage

module jd_dc_mul_csa #(
    parameter  int unsigned              AWidth = 18,
    parameter  int unsigned              BWidth = 16,
    localparam int unsigned              PWidth = AWidth + BWidth,
    parameter  logic        [PWidth-1:0] Addend = '0
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic signed [AWidth-1:0] a_i,
    input  logic signed [BWidth-1:0] b_i,
    output logic        [PWidth-1:0] sum_o,
    output logic        [PWidth-1:0] carry_o
);

  // One row per bit of b and a correction row
  localparam int unsigned Rows = BWidth + 1;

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

  // Sum of the constants that replace the sign extension of every row
  localparam logic [PWidth-1:0] TopBit = {1'b1, {(PWidth - 1) {1'b0}}};
  localparam logic [PWidth-1:0] Correction = TopBit + (TopBit >> BWidth) + (TopBit >> AWidth);

  typedef struct packed {
    logic [PWidth-1:0] sum;
    logic [PWidth-1:0] carry;
  } pair_t;

  pair_t pair_q;

  // Form the partial products without sign extension. Every product bit of one sign bit and one
  // magnitude bit counts negative, so it is inverted and the correction row restores the sum.
  function automatic pair_t reduce(input logic signed [AWidth-1:0] a,
                                   input logic signed [BWidth-1:0] b);
    logic [PWidth-1:0] row[Levels+1][Rows];
    for (int level = 0; level <= Levels; level++) begin
      for (int k = 0; k < Rows; k++) begin
        row[level][k] = '0;
      end
    end
    for (int k = 0; k < BWidth - 1; k++) begin
      row[0][k] = PWidth'({!(a[AWidth-1] && b[k]), a[AWidth-2:0] & {(AWidth - 1) {b[k]}}}) << k;
    end
    row[0][BWidth-1] = PWidth'({a[AWidth-1] && b[BWidth-1],
                                ~(a[AWidth-2:0] & {(AWidth - 1) {b[BWidth-1]}})}) << (BWidth - 1);
    row[0][BWidth] = Correction + Addend;

    // Reduce three rows to two at each level
    for (int level = 0; level < Levels; level++) begin
      for (int group = 0; group < rows_after(level) / 3; group++) begin
        row[level+1][2*group] = row[level][3*group] ^ row[level][3*group+1] ^ row[level][3*group+2];
        row[level+1][2*group+1] = ((row[level][3*group] & row[level][3*group+1])
            | (row[level][3*group] & row[level][3*group+2])
            | (row[level][3*group+1] & row[level][3*group+2])) << 1;
      end
      for (int k = 3 * (rows_after(level) / 3); k < rows_after(level); k++) begin
        row[level+1][k-rows_after(level)/3] = row[level][k];
      end
    end
    return '{sum: row[Levels][0], carry: row[Levels][1]};
  endfunction

  // Reduce only in enabled cycles, so that a held stage also costs no simulation time
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      pair_q <= reduce(a_i, b_i);
    end
  end

  assign sum_o   = pair_q.sum;
  assign carry_o = pair_q.carry;

endmodule
