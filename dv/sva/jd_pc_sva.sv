// Pulse compressor latency assertions

module jd_pc_sva (
    input logic                 clk_i,
    input logic                 rst_ni,
    input jd_pkg::launch_regs_t launch_regs_i,
    input jd_pkg::ring_t        ring_i,
    input jd_pkg::dc_bin_t      dc_i,
    input jd_pkg::dc_bin_t      pc_o
);

  import jd_pkg::*;
  import jd_pc_sched_pkg::UnitLatency;

  localparam int unsigned SettleWidth = $clog2(UnitLatency + 1);

  logic chirp;
  logic in_sop;
  len_t index;
  len_t index_q;
  len_t length_q;
  len_t length;
  logic kept;
  logic last;
  logic [SettleWidth-1:0] settled_q;

  assign chirp  = (launch_regs_i.launch_mode == LAUNCH_CHIRP);
  assign in_sop = chirp && dc_i.hdr.valid && dc_i.hdr.sop;

  // Number every input bin of the pulse, because the bin field of the look-ahead wraps
  assign index  = in_sop ? '0 : index_q;
  assign length = in_sop ? ring_i[dc_i.hdr.ring_idx].cfg.win_length : length_q;
  assign kept   = chirp && dc_i.hdr.valid && (index < length);
  assign last   = kept && (index == length - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q   <= '0;
      length_q  <= '0;
      settled_q <= '0;
    end else begin
      if (chirp && dc_i.hdr.valid) begin
        index_q <= index + 1'b1;
      end
      if (in_sop) begin
        length_q <= length;
      end
      if (!chirp) begin
        settled_q <= '0;
      end else if (settled_q != SettleWidth'(UnitLatency)) begin
        settled_q <= settled_q + 1'b1;
      end
    end
  end

  // verilog_format: off
  // Every bin up to W - 1 leaves exactly D cycles after it arrived, with its own header
  property p_bin_leaves;
    bin_t bin;
    ring_idx_t ring_idx;
    logic sop;
    logic eop;
    @(posedge clk_i) disable iff (!rst_ni)
    (kept, bin = dc_i.hdr.bin, ring_idx = dc_i.hdr.ring_idx, sop = dc_i.hdr.sop, eop = last)
        |-> ##UnitLatency (pc_o.hdr.valid && pc_o.hdr.bin == bin &&
                           pc_o.hdr.ring_idx == ring_idx && pc_o.hdr.sop == sop &&
                           pc_o.hdr.eop == eop);
  endproperty

  a_pc_bin_leaves :
  assert property (p_bin_leaves)
  else $error("%m: a_pc_bin_leaves");

  // No other bin leaves, once the unit has been in chirp mode for D cycles since the reset
  a_pc_no_other_bin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chirp && settled_q == SettleWidth'(UnitLatency) && pc_o.hdr.valid
                   |-> $past(kept, UnitLatency))
  else $error("%m: a_pc_no_other_bin");
  // verilog_format: on

endmodule

bind jd_pulse_compress jd_pc_sva u_pc_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .launch_regs_i(launch_regs_i),
    .ring_i       (ring_i),
    .dc_i         (dc_i),
    .pc_o         (pc_o)
);
