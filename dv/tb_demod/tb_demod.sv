// Phase demodulator testbench top

module tb_demod;

  logic clk = 1'b0;

  // Run the clock
  always #1 clk = ~clk;

  tb_demod_if vif (.clk(clk));

  jd_phase_demod u_dut (
      .clk_i(clk),
      .rst_ni(vif.rst_n),
      .dc_i(vif.dc),
      .ring_i(vif.ring),
      .rec_req_o(vif.rec_req),
      .rec_rsp_i(vif.rec_rsp),
      .dm_o(vif.dm),
      .demod_events_o(vif.events)
  );

  initial begin
    tb_demod_pkg::demod_env env;
    env = new(vif);
    env.run();
    $finish;
  end

endmodule
