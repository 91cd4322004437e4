// State streamer testbench top

module tb_streamer;

  logic clk = 1'b0;

  // Run the clock
  always #1 clk = ~clk;

  tb_streamer_if vif (.clk(clk));

  jd_state_streamer u_dut (
      .clk_i(clk),
      .rst_ni(vif.rst_n),
      .enable_i(vif.enable),
      .ring_i(vif.ring),
      .rec_req_i(vif.rec_req),
      .rec_rsp_o(vif.rec_rsp),
      .rec_wr_i(vif.rec_wr),
      .axi_req_o(vif.axi_req),
      .axi_rsp_i(vif.axi_rsp),
      .stream_events_o(vif.events),
      .idle_o(vif.idle)
  );

  // Handshake rules at the manager port
  property p_held(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!vif.rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_ar_held :
  assert property (p_held(vif.axi_req.ar_valid, vif.axi_rsp.ar_ready, 512'(vif.axi_req.ar)));
  a_aw_held :
  assert property (p_held(vif.axi_req.aw_valid, vif.axi_rsp.aw_ready, 512'(vif.axi_req.aw)));
  a_w_held :
  assert property (p_held(vif.axi_req.w_valid, vif.axi_rsp.w_ready, 512'(vif.axi_req.w)));

  a_rready_one_cycle :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   !vif.axi_req.r_ready |=> vif.axi_req.r_ready);

  // Fixed response latency
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.rec_req.valid |-> ##8 vif.rec_rsp.valid);
  a_rsp_unasked :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   !vif.rec_req.valid |-> ##8 !vif.rec_rsp.valid);

  initial begin
    tb_streamer_pkg::streamer_env env;
    env = new(vif);
    env.run();
    $finish;
  end

endmodule
