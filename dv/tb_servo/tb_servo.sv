// PPS servo testbench

module tb_servo;
  import jd_pkg::*;
  import jd_env_pkg::*;
  import jd_servo_tests_pkg::*;

  tb_servo_if bus ();

  logic [SerBins-1:0] pps_ref;
  logic [FracWidth-1:0] ref_phase_frac;
  logic dac_sclk;
  logic dac_sync_n;
  logic dac_sdin;
  launch_desc_t launch_desc;
  step_t step_notice;

  jd_time_base u_time_base (
      .clk_i           (bus.clk),
      .rst_ni          (bus.rst_n),
      .tb_regs_i       (bus.tb_regs),
      .sw_step_i       (bus.sw_step),
      .servo_step_i    (bus.servo_step),
      .time_o          (bus.time_now),
      .step_o          (bus.step_applied),
      .step_notice_o   (step_notice),
      .ref_phase_ns_o  (bus.ref_phase_ns),
      .ref_phase_frac_o(ref_phase_frac),
      .step_busy_o     (bus.step_busy),
      .pps_out_ser_o   (bus.pps_out)
  );

  jd_pps_servo u_pps_servo (
      .clk_i           (bus.clk),
      .rst_ni          (bus.rst_n),
      .pps_ref_des_i   (pps_ref),
      .time_i          (bus.time_now),
      .ref_phase_ns_i  (bus.ref_phase_ns),
      .ref_phase_frac_i(ref_phase_frac),
      .tb_regs_i       (bus.tb_regs),
      .servo_regs_i    (bus.servo_regs),
      .servo_step_o    (bus.servo_step),
      .servo_status_o  (bus.servo_status),
      .servo_events_o  (bus.servo_events),
      .dac_sclk_o      (dac_sclk),
      .dac_sync_no     (dac_sync_n),
      .dac_sdin_o      (dac_sdin)
  );

  jd_pulse_scheduler u_pulse_scheduler (
      .clk_i         (bus.clk),
      .rst_ni        (bus.rst_n),
      .time_i        (bus.time_now),
      .step_i        (bus.step_applied),
      .step_notice_i (step_notice),
      .tb_regs_i     (bus.tb_regs),
      .launch_regs_i ('0),
      .sched_cmd_i   (bus.sched_cmd),
      .ring_i        (bus.ring),
      .ring_cur_idx_i(bus.ring_cur_idx),
      .servo_status_i(bus.servo_status),
      .launch_ser_o  (bus.launch_word),
      .launch_o      (bus.launch),
      .launch_desc_o (launch_desc),
      .sched_status_o(bus.sched_status),
      .sched_events_o(bus.sched_events)
  );

  // Clock of 1.875 ns
  initial bus.clk = 1'b0;
  always begin
    #938 bus.clk = 1'b1;
    #937 bus.clk = 1'b0;
  end

  jd_servo_tests tests;

  // Step the plant and the checkers on the pins of the cycle that ends
  always @(posedge bus.clk) begin
    bus.cycle <= bus.cycle + 1;
    if (tests != null) begin
      pps_ref <= tests.tick(bus.cycle, dac_sclk, dac_sync_n, dac_sdin);
      if (tests.model != null) coverage().servo_state(int'(tests.model.state));
      if (bus.cycle >= tests.max_cycles) begin
        $display("TEST FAILED: cycle watchdog at %0d", bus.cycle);
        $finish;
      end
    end
  end

  initial begin
    bus.cycle = 0;
    pps_ref = '0;

    // Give the asynchronous reset a falling edge before the first clock edge
    bus.rst_n = 1'b1;
    #100 bus.rst_n = 1'b0;
    tests = new(bus);
    tests.run_test(tests.test_name);
    tests.finish_test();
    $finish;
  end
endmodule
