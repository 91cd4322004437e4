// Placement window

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_tb_window (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  jd_pkg::addend_t    addend_i,
    input  jd_pkg::addend_t    addend_next_i,
    output jd_tb_pkg::window_t window_o
);

`ifndef SYNTHESIS
  `define JD_WIN_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_WIN_ASSERT(name, prop)
`endif

  import jd_tb_pkg::*;

  mult_t whole;
  mult_t eighth;
  window_t low_q;
  window_t high_q;

  // Count one whole addend and k eighths of the next one, both in eighths
  assign whole  = mult_t'(addend_i) << 3;
  assign eighth = mult_t'(addend_next_i);

  // Split each multiple into its low two bits of k and the rest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q  <= '0;
      high_q <= '0;
    end else begin
      for (int unsigned k = 0; k <= PlaceFirst; k++) begin
        low_q[k]  <= (k[0] ? eighth : '0) + (k[1] ? eighth << 1 : '0);
        high_q[k] <= whole + (k[2] ? eighth << 2 : '0) + (k[3] ? eighth << 3 : '0);
      end
    end
  end

  // Add the two halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_o <= '0;
    end else begin
      for (int k = 0; k <= PlaceFirst; k++) begin
        window_o[k] <= low_q[k] + high_q[k];
      end
    end
  end

  // Invariants, once both stages hold values from after reset
`ifndef SYNTHESIS
  logic [1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else begin
      filled_q <= {filled_q[0], 1'b1};
    end
  end

  `JD_WIN_ASSERT(a_whole, !filled_q[1] || window_o[0] == mult_t'($past(addend_i, 2)) << 3)
  `JD_WIN_ASSERT(a_span, !filled_q[1] ||
                  window_o[PlaceFirst] - window_o[0] == mult_t'($past(addend_next_i, 2)) << 3)
`endif

  `undef JD_WIN_ASSERT

endmodule
