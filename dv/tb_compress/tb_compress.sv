// Pulse compressor testbench top

module tb_compress;

  logic clk = 1'b0;

  // Run the clock with room for a settle delay after each drive
  always #5 clk = ~clk;

  tb_compress_if vif (.clk(clk));

  // Count the cycle parity from reset, as the capture does for the compressor in the block
  logic odd_cycle;
  always_ff @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      odd_cycle <= 1'b0;
    end else begin
      odd_cycle <= !odd_cycle;
    end
  end

  jd_pulse_compress u_dut (
      .clk_i(clk),
      .rst_ni(vif.rst_n),
      .launch_regs_i(vif.launch_regs),
      .odd_cycle_i(odd_cycle),
      .ring_i(vif.ring),
      .dc_i(vif.dc),
      .dc_unsettled_i(vif.dc_unsettled),
      .h_wr_i(vif.h_wr),
      .pc_o(vif.pc),
      .comp_busy_o(vif.comp_busy),
      .comp_events_o(vif.events),
      .idle_o(vif.idle)
  );

  // Events only come with an output bin
  a_events_with_bin :
  assert property (@(posedge clk) disable iff (!vif.rst_n) vif.events != '0 |-> vif.pc.hdr.valid);

  // Never two output bins in a row
  a_one_bin_per_slot :
  assert property (@(posedge clk) disable iff (!vif.rst_n) vif.pc.hdr.valid |=> !vif.pc.hdr.valid);

  initial begin
    tb_compress_pkg::comp_env env;
    env = new(vif);
    env.run();
    $finish;
  end

endmodule
