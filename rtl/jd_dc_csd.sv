// Constant-coefficient sum in signed digits

module jd_dc_csd #(
    parameter int unsigned Inputs = 4,
    parameter int unsigned InWidth = 19,
    parameter int unsigned CoefWidth = 17,
    parameter logic signed [CoefWidth-1:0] Coef[Inputs] = '{default: '0},
    parameter int unsigned GroupTerms = 8,
    parameter int unsigned OutWidth = InWidth + CoefWidth + 4,
    parameter logic signed [OutWidth-1:0] Offset = '0
) (
    input  logic                                    clk_i,
    input  logic signed [  Inputs-1:0][InWidth-1:0] in_i,
    input  logic signed [OutWidth-1:0]              extra_i,
    output logic signed [OutWidth-1:0]              sum_o
);

  localparam int unsigned Digits = CoefWidth + 1;

  typedef logic [Inputs-1:0][Digits-1:0] digit_map_t;
  typedef logic [Inputs-1:0][Digits-1:0][7:0] group_map_t;

  // Recode every coefficient into nonadjacent signed digits, plus and minus
  function automatic digit_map_t recode(input logic negative);
    logic signed [Digits:0] rest;
    digit_map_t digits;
    digits = '0;
    for (int index = 0; index < Inputs; index++) begin
      rest = (Digits + 1)'(Coef[index]);
      for (int position = 0; position < Digits; position++) begin
        if (rest[0]) begin
          if (rest[1]) begin
            digits[index][position] = negative;
            rest = rest + 1'b1;
          end else begin
            digits[index][position] = !negative;
            rest = rest - 1'b1;
          end
        end
        rest = rest >>> 1;
      end
    end
    return digits;
  endfunction

  localparam digit_map_t Plus = recode(1'b0);
  localparam digit_map_t Minus = recode(1'b1);
  localparam digit_map_t Used = Plus | Minus;

  // Deal the digits out to groups in order, GroupTerms to a group
  function automatic group_map_t assign_groups();
    group_map_t  groups;
    int unsigned rank;
    groups = '0;
    rank   = 0;
    for (int index = 0; index < Inputs; index++) begin
      for (int position = 0; position < Digits; position++) begin
        if (Used[index][position]) begin
          groups[index][position] = 8'(rank / GroupTerms);
          rank++;
        end
      end
    end
    return groups;
  endfunction

  localparam group_map_t GroupOf = assign_groups();
  localparam int unsigned Terms = $countones(Used);
  localparam int unsigned Groups = (Terms + GroupTerms - 1) / GroupTerms;

  logic signed [Inputs-1:0][OutWidth-1:0] operand;
  logic signed [OutWidth-1:0] group[Groups];
  logic signed [OutWidth-1:0] group_q[Groups];
  logic signed [OutWidth-1:0] sum;
  logic signed [OutWidth-1:0] sum_q;

  for (genvar index = 0; index < Inputs; index++) begin : g_operand
    assign operand[index] = OutWidth'($signed(in_i[index]));
  end

  // Add or subtract the shifted input for each digit of its group
  always_comb begin
    for (int number = 0; number < Groups; number++) begin
      group[number] = '0;
      for (int index = 0; index < Inputs; index++) begin
        for (int position = 0; position < Digits; position++) begin
          if (GroupOf[index][position] == 8'(number)) begin
            if (Plus[index][position]) begin
              group[number] = group[number] + (operand[index] <<< position);
            end
            if (Minus[index][position]) begin
              group[number] = group[number] - (operand[index] <<< position);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group;
  end

  // Add the groups, the offset and the extra term, which arrives one cycle after its inputs
  always_comb begin
    sum = extra_i + Offset;
    for (int number = 0; number < Groups; number++) begin
      sum = sum + group_q[number];
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum;
  end

  assign sum_o = sum_q;

endmodule
