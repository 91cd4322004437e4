// Addend multiples

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_tb_multiples #(
    parameter int First = 0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  jd_pkg::addend_t       addend_i,
    output jd_tb_pkg::multiples_t multiples_o
);

`ifndef SYNTHESIS
  `define JD_MULT_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_MULT_ASSERT(name, prop)
`endif

  import jd_tb_pkg::*;

  mult_t base;
  mult_t [NumMultiples-1:0] low_q;
  mult_t [NumMultiples-1:0] high_q;

  assign base = mult_t'(addend_i);

  // Split each multiple into its low two bits and high bits of the factor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q  <= '0;
      high_q <= '0;
    end else begin
      for (int unsigned j = 0; j < NumMultiples; j++) begin
        low_q[j]  <= (j[0] ? base : '0) + (j[1] ? base << 1 : '0);
        high_q[j] <= (j[2] ? base << 2 : '0) + ((j[3] || j[4]) ? base << (j[4] ? 4 : 3) : '0);
      end
    end
  end

  // Add the two halves of the multiples in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiples_o <= '0;
    end else begin
      for (int j = 0; j < NumMultiples; j++) begin
        multiples_o[j] <= (j >= First) ? low_q[j] + high_q[j] : '0;
      end
    end
  end

  // Invariants
  `JD_MULT_ASSERT(a_double, multiples_o[16] == multiples_o[8] << 1)

  `undef JD_MULT_ASSERT

endmodule
