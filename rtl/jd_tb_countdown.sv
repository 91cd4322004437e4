// Event countdown

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_tb_countdown (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  jd_tb_pkg::span_t         tick_i,
    input  jd_tb_pkg::span_t         event_i,
    input  logic                     alt_valid_i,
    input  logic                     alt_fresh_i,
    input  jd_tb_pkg::span_t         alt_i,
    input  logic                     veto_i,
    input  jd_tb_pkg::place_t        next_place_i,
    input  logic                     load_i,
    input  jd_tb_pkg::span_t         load_value_i,
    input  jd_tb_pkg::place_t        load_place_i,
    output logic                     alt_taken_o,
    output logic                     hit_o,
    output logic              [ 2:0] bin_o,
    output logic                     skip_o,
    output logic signed       [31:0] value_ns_o,
    output logic                     value_carry_o,
    output logic              [31:0] value_frac_o
);

`ifndef SYNTHESIS
  `define JD_CD_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_CD_ASSERT(name, prop)
`endif

  import jd_tb_pkg::*;

  span_t count_q;
  logic carry_q;
  logic hit_q;
  logic [2:0] bin_q;

  span_t op;
  logic negative;
  logic [32:0] frac_sum;

  // Detect a remainder below zero
  assign negative = count_q.ns[31] && !(carry_q && (&count_q.ns));

  // Choose this cycle's operand
  // A step operand that has just arrived waits one cycle when the old count predicts a launch,
  // because that launch leaves before the stepped time does. It goes ahead of the period added for
  // a passed grid point, so that the step decides which grid points have passed.
  always_comb begin
    op = tick_i;
    alt_taken_o = 1'b0;
    skip_o = 1'b0;
    if (load_i) begin
      op = tick_i;
    end else if (hit_q) begin
      op = event_i;
    end else if (alt_valid_i && !(alt_fresh_i && next_place_i.in_range)) begin
      op = alt_i;
      alt_taken_o = 1'b1;
    end else if (negative) begin
      op = event_i;
      skip_o = 1'b1;
    end
  end

  assign frac_sum = {1'b0, count_q.frac} + {1'b0, op.frac};

  // Advance with the fraction carry held for one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      carry_q <= 1'b0;
      hit_q   <= 1'b0;
      bin_q   <= '0;
    end else if (load_i) begin
      count_q <= load_value_i;
      carry_q <= 1'b0;
      hit_q   <= load_place_i.in_range;
      bin_q   <= load_place_i.bin;
    end else begin
      count_q.frac <= frac_sum[31:0];
      carry_q <= frac_sum[32];
      count_q.ns <= count_q.ns + op.ns + $signed({31'd0, carry_q});
      hit_q <= next_place_i.in_range && !(alt_valid_i && !alt_fresh_i) && !veto_i;
      bin_q <= next_place_i.bin;
    end
  end

  assign hit_o = hit_q;
  assign bin_o = bin_q;
  assign value_ns_o = count_q.ns;
  assign value_carry_o = carry_q;
  assign value_frac_o = count_q.frac;

  // Invariants
  `JD_CD_ASSERT(a_hit_placed, hit_q |-> count_q.ns[31:4] == '0 || (&count_q.ns && carry_q))
  `JD_CD_ASSERT(a_skip_negative, skip_o |-> negative && !hit_q)
  `JD_CD_ASSERT(a_alt_requested, alt_taken_o |-> alt_valid_i)
  `JD_CD_ASSERT(a_alt_no_hit, alt_taken_o |-> !next_place_i.in_range || !alt_fresh_i)

  `undef JD_CD_ASSERT

endmodule
