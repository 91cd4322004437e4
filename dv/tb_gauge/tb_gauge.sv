// Gauge filter and trace packer testbench

module tb_gauge;
  import jd_pkg::*;
  import jd_regs_pkg::*;
  import jd_env_pkg::*;
  import jd_gauge_tests_pkg::*;

  tb_gauge_if bus ();

  // Clock and reset of the test interface
  logic clk;
  logic rst_n;
  assign clk   = bus.clk;
  assign rst_n = bus.rst_n;

  `include "tb_harness.svh"

  // Clock of 1.875 ns
  initial bus.clk = 1'b0;
  always begin
    #938 bus.clk = 1'b1;
    #937 bus.clk = 1'b0;
  end

  assign bus.axis_valid = axis.valid;

  jd_gauge_tests tests;
  jd_env env;

  // Step the partners, watch the memory and drive the next inputs
  always @(posedge bus.clk) begin
    if (tests != null) begin
      env = tests.env;
      if (bus.rst_n && axi_req.ar_valid && env.mem.rsp.ar_ready) tests.snapshot_read(axi_req.ar.addr, env.cycle + 1);
      env.tick(!bus.rst_n, pready, prdata, pslverr, axi_req, axis, launch_word, pps_out);
      tests.drive_converter();
      tests.prepare_writes();
      adc_x <= env.adc_x;
      adc_y <= env.adc_y;
      pps_ref <= env.pps_word;
      paddr <= env.apb.paddr;
      psel <= env.apb.psel;
      penable <= env.apb.penable;
      pwrite <= env.apb.pwrite;
      pwdata <= env.apb.pwdata;
      pstrb <= env.apb.pstrb;
      axi_rsp <= env.mem.rsp;
      tready <= env.sink.tready;
      if (env.cycle >= tests.max_cycles) begin
        $display("TEST FAILED: watchdog at cycle %0d", env.cycle);
        $finish;
      end
    end
  end

  initial begin
    tests = new(bus);

    // Give the asynchronous reset a falling edge before the first clock edge
    bus.rst_n = 1'b1;
    #100 bus.rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    adc_x = '0;
    adc_y = '0;
    pps_ref = '0;
    axi_rsp = tests.env.mem.rsp;
    tready = 1'b0;
    tests.run_test(tests.test_name);
    tests.finish_test();
  end
endmodule
