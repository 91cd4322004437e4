// Jackdaw-DAS top-level testbench

module tb_top;
  import jd_pkg::*;
  import jd_regs_pkg::*;
  import jd_env_pkg::*;
  import jd_top_tests_pkg::*;

  tb_top_if bus ();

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

  jd_top_tests tests;
  jd_env env;

  // Step the partners and drive the next inputs
  always @(posedge bus.clk) begin
    if (tests != null) begin
      env = tests.env;
      env.irq = irq;
      env.aom_dac = aom_dac;
      env.tick(!bus.rst_n, pready, prdata, pslverr, axi_req, axis, launch_word, pps_out);
      adc_x <= env.adc_x;
      adc_y <= env.adc_y;
      if (tests.plant != null)
        pps_ref <= tests.plant_tick(longint'(env.cycle) - 1, dac_sclk, dac_sync_n, dac_sdin, pps_out, irq);
      else pps_ref <= env.pps_word;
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
