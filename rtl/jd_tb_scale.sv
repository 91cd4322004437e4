// Addend times a latency

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_tb_scale (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  jd_pkg::addend_t        addend_i,
    input  logic             [8:0] factor_i,
    output jd_tb_pkg::mult_t       product_o
);

`ifndef SYNTHESIS
  `define JD_SCALE_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_SCALE_ASSERT(name, prop)
`endif

  import jd_tb_pkg::*;

  localparam int unsigned FactorWidth = 9;

  logic [3:0] count_q;
  mult_t accum_q;
  mult_t multiplicand_q;
  logic [FactorWidth-1:0] multiplier_q;

  // Shift and add one factor bit per cycle, then publish and restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      accum_q <= '0;
      multiplicand_q <= '0;
      multiplier_q <= '0;
      product_o <= '0;
    end else if (count_q == 4'(FactorWidth)) begin
      product_o <= accum_q;
      accum_q <= '0;
      multiplicand_q <= mult_t'(addend_i);
      multiplier_q <= factor_i;
      count_q <= '0;
    end else begin
      accum_q <= accum_q + (multiplier_q[0] ? multiplicand_q : '0);
      multiplicand_q <= multiplicand_q << 1;
      multiplier_q <= multiplier_q >> 1;
      count_q <= count_q + 4'd1;
    end
  end

  // Invariants
  `JD_SCALE_ASSERT(a_count_range, count_q <= 4'(FactorWidth))

  `undef JD_SCALE_ASSERT

endmodule
