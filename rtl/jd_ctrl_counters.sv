// Saturating event counters

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_ctrl_counters #(
    parameter int unsigned Count = 18,
    parameter int unsigned Width = jd_pkg::CountWidth
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [Count-1:0]            event_i,
    input  logic [Count-1:0]            clear_i,
    output logic [Count-1:0][Width-1:0] count_o
);

`ifndef SYNTHESIS
  `define JD_CTRL_CNT_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");
`else
  `define JD_CTRL_CNT_ASSERT(name, prop)
`endif

  logic [Count-1:0][Width-1:0] count_q;
  logic [Count-1:0][Width-1:0] count_d;

  // Count, saturate, clear
  always_comb begin
    for (int unsigned i = 0; i < Count; i++) begin
      if (clear_i[i]) begin
        count_d[i] = Width'(event_i[i]);
      end else if (event_i[i] && !(&count_q[i])) begin
        count_d[i] = count_q[i] + 1'b1;
      end else begin
        count_d[i] = count_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  // Check saturation and clearing
  for (genvar i = 0; i < Count; i++) begin : g_check
    `JD_CTRL_CNT_ASSERT(a_saturated_holds, &count_q[i] && !clear_i[i] |=> &count_q[i])
    `JD_CTRL_CNT_ASSERT(a_clear_lands, clear_i[i] |=> count_q[i] <= Width'(1'b1))
    `JD_CTRL_CNT_ASSERT(a_never_wraps, !clear_i[i] |=> count_q[i] >= $past(count_q[i]))
  end

  `undef JD_CTRL_CNT_ASSERT

endmodule
