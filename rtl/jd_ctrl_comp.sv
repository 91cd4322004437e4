// Compressor coefficient port and set rule

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_ctrl_comp
  import jd_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   enable_i,
    input  logic                   idle_i,
    input  logic                   active_set_i,
    input  logic                   launch_valid_i,
    input  logic  [  CompSets-1:0] comp_busy_i,
    input  logic                   addr_write_i,
    input  logic  [  HAddrWidth:0] addr_bits_i,
    input  logic  [  HAddrWidth:0] addr_mask_i,
    input  logic                   data_write_i,
    input  logic  [HCoefWidth-1:0] data_i_i,
    input  logic  [HCoefWidth-1:0] data_q_i,
    output logic  [  HAddrWidth:0] h_addr_o,
    output logic  [  CompSets-1:0] set_busy_o,
    output h_wr_t                  h_wr_o
);

`ifndef SYNTHESIS
  `define JD_CTRL_COMP_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");
`else
  `define JD_CTRL_COMP_ASSERT(name, prop)
`endif

  logic launched_valid_q;
  logic launched_set_q;
  logic [HAddrWidth:0] h_addr_q;
  h_wr_t h_wr_q;
  logic in_use;
  logic addressed_busy;

  // Take the launched pulse's set from the newest ring entry, which the launch always names
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launched_valid_q <= 1'b0;
      launched_set_q   <= 1'b0;
    end else if (launch_valid_i) begin
      launched_valid_q <= 1'b1;
      launched_set_q   <= active_set_i;
    end
  end

  // Mark the sets of the next pulse, the last launched pulse and the pulses in flight until the
  // drain is over
  assign in_use = enable_i || !idle_i;

  always_comb begin
    for (int unsigned s = 0; s < CompSets; s++) begin
      set_busy_o[s] = in_use && (active_set_i == s[0] || (launched_valid_q && launched_set_q == s[0])
          || comp_busy_i[s]);
    end
  end

  // Store one coefficient and step the address within its set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_addr_q <= '0;
      h_wr_q   <= '0;
    end else begin
      h_wr_q.valid <= 1'b0;
      if (addr_write_i) begin
        h_addr_q <= (h_addr_q & ~addr_mask_i) | addr_bits_i;
      end else if (data_write_i) begin
        h_wr_q.valid <= 1'b1;
        h_wr_q.set <= h_addr_q[HAddrWidth];
        h_wr_q.addr <= h_addr_q[HAddrWidth-1:0];
        h_wr_q.i <= signed'(data_i_i);
        h_wr_q.q <= signed'(data_q_i);
        h_addr_q[HAddrWidth-1:0] <= h_addr_q[HAddrWidth-1:0] + 1'b1;
      end
    end
  end

  assign addressed_busy = set_busy_o[h_addr_q[HAddrWidth]];
  assign h_addr_o = h_addr_q;
  assign h_wr_o = h_wr_q;

  // Check the set rule
  `JD_CTRL_COMP_ASSERT(a_write_into_free_set, data_write_i |-> !$past(addressed_busy))
  `JD_CTRL_COMP_ASSERT(a_one_write_per_access, h_wr_q.valid |=> !h_wr_q.valid)
  `JD_CTRL_COMP_ASSERT(a_no_address_and_data, !(addr_write_i && data_write_i))

  `undef JD_CTRL_COMP_ASSERT

endmodule
