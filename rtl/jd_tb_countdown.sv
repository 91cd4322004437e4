// Event countdown

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_tb_countdown (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  jd_tb_pkg::multiples_t        multiples_i,
    input  jd_tb_pkg::span_t             tick_i,
    input  jd_tb_pkg::span_t             event_i,
    input  logic                         alt_valid_i,
    input  logic                         alt_fresh_i,
    input  jd_tb_pkg::span_t             alt_i,
    input  logic                         veto_i,
    input  logic                         preload_i,
    input  jd_tb_pkg::span_t             preload_value_i,
    input  logic                         load_i,
    output logic                         alt_taken_o,
    output logic                         hit_o,
    output logic                  [ 2:0] bin_o,
    output logic                  [ 2:0] bin_next_o,
    output logic                         skip_o,
    output logic signed           [31:0] value_ns_o,
    output logic                         value_carry_o,
    output logic                  [31:0] value_frac_o
);

`ifndef SYNTHESIS
  `define JD_CD_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_CD_ASSERT(name, prop)
`endif

  import jd_tb_pkg::*;

  localparam int unsigned CompareWidth = 43;
  localparam int unsigned SmallNsBits = 7;

  typedef struct packed {
    logic in_range;
    logic [2:0] bin;
  } place_t;

  span_t count_q;
  logic carry_q;
  logic hit_q;
  logic [2:0] bin_q;
  place_t held_q;
  span_t held_value_q;

  span_t op;
  logic negative;
  logic [32:0] frac_sum;
  place_t next_place;
  place_t load_place;

  // Place a value against multiples first to first+8 of the addend eighth
  function automatic place_t place(logic signed [31:0] ns, logic carry, logic [31:0] frac,
                                   multiples_t multiples, int first);
    logic near;
    logic [SmallNsBits:0] whole;
    logic [CompareWidth-1:0] scaled;
    logic [8:0] above;
    place_t result;
    near   = (ns[31:SmallNsBits] == '0);
    whole  = {1'b0, ns[SmallNsBits-1:0]} + (SmallNsBits + 1)'(carry);
    scaled = {whole, frac, 3'b000};
    for (int j = 0; j <= 8; j++) begin
      above[j] = near && (scaled >= CompareWidth'(multiples[first+j]));
    end
    result.in_range = above[0] && !above[8];
    result.bin = 3'(32'(above[1]) + 32'(above[2]) + 32'(above[3]) + 32'(above[4]) +
                    32'(above[5]) + 32'(above[6]) + 32'(above[7]));
    return result;
  endfunction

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
    end else if (alt_valid_i && !(alt_fresh_i && next_place.in_range)) begin
      op = alt_i;
      alt_taken_o = 1'b1;
    end else if (negative) begin
      op = event_i;
      skip_o = 1'b1;
    end
  end

  // Decide one cycle ahead whether the next value lands in the first cycle
  assign next_place = place(count_q.ns, carry_q, count_q.frac, multiples_i, 8);
  assign bin_next_o = next_place.bin;
  assign load_place = place(preload_value_i.ns, 1'b0, preload_value_i.frac, multiples_i, 0);

  assign frac_sum   = {1'b0, count_q.frac} + {1'b0, op.frac};

  // Advance with the fraction carry held for one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      carry_q <= 1'b0;
      hit_q   <= 1'b0;
      bin_q   <= '0;
    end else if (load_i) begin
      count_q <= held_value_q;
      carry_q <= 1'b0;
      hit_q   <= held_q.in_range;
      bin_q   <= held_q.bin;
    end else begin
      count_q.frac <= frac_sum[31:0];
      carry_q <= frac_sum[32];
      count_q.ns <= count_q.ns + op.ns + $signed({31'd0, carry_q});
      hit_q <= next_place.in_range && !(alt_valid_i && !alt_fresh_i) && !veto_i;
      bin_q <= next_place.bin;
    end
  end

  // Hold a value and its placement until the load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_value_q <= '0;
    end else if (preload_i) begin
      held_q <= load_place;
      held_value_q <= preload_value_i;
    end else if (load_i) begin
      held_q <= '0;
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
  `JD_CD_ASSERT(a_alt_no_hit, alt_taken_o |-> !next_place.in_range || !alt_fresh_i)
  `JD_CD_ASSERT(a_load_preloaded, load_i |-> $past(preload_i) || held_q == '0)

  `undef JD_CD_ASSERT

endmodule
