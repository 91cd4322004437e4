// Gate-level reset check

`timescale 1ns / 1ps

module tb_gate_reset;
  import jd_pkg::*;

  localparam int unsigned ResetCycles = 20;
  localparam int unsigned RunCycles = 400;
  localparam real HalfPeriod = 0.9375;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  `include "tb_harness.svh"

  // Hold the inputs idle and accept every address and data beat with no response
  initial begin
    adc_x = '0;
    adc_y = '0;
    tready = 1'b1;
    pps_ref = '0;
    axi_rsp = '0;
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    axi_rsp.ar_ready = 1'b1;
  end

  always #(HalfPeriod) clk = ~clk;

  // Check one control output for unknown bits
  task automatic check(input string name, input logic [SerBins-1:0] value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $display("cycle %0d: %s is unknown (%b)", cycle, name, value);
    end
  endtask

  // Check every control output after each rising edge
  task automatic check_outputs();
    check("pready_o", {7'b0, pready});
    check("pslverr_o", {7'b0, pslverr});
    check("m_axi_awvalid_o", {7'b0, axi_req.aw_valid});
    check("m_axi_wvalid_o", {7'b0, axi_req.w_valid});
    check("m_axi_bready_o", {7'b0, axi_req.b_ready});
    check("m_axi_arvalid_o", {7'b0, axi_req.ar_valid});
    check("m_axi_rready_o", {7'b0, axi_req.r_ready});
    check("m_axis_tvalid_o", {7'b0, axis.valid});
    check("irq_o", {7'b0, irq});
    check("dac_sclk_o", {7'b0, dac_sclk});
    check("dac_sync_no", {7'b0, dac_sync_n});
    check("dac_sdin_o", {7'b0, dac_sdin});
    check("pps_out_ser_o", pps_out);
    check("launch_ser_o", launch_word);
  endtask

  // Expect the reset value of an output while rst_ni is low
  task automatic expect_low(input string name, input logic [SerBins-1:0] value);
    if (value !== '0) begin
      errors++;
      if (errors <= 20) $display("cycle %0d of reset: %s is %b, not 0", cycle, name, value);
    end
  endtask

  initial begin
    $display("gate reset: %0d cycles in reset, %0d after", ResetCycles, RunCycles);

    // Drop reset before the first clock edge. A reset held low from time 0 has no falling edge, and the
    // flops would stay unknown until that clock edge.
    #0.1 rst_n = 1'b0;

    // Hold reset and check the reset values from the first edge
    for (cycle = 1; cycle <= ResetCycles; cycle++) begin
      @(posedge clk);
      #0.5 check_outputs();
      expect_low("pready_o", {7'b0, pready});
      expect_low("m_axi_awvalid_o", {7'b0, axi_req.aw_valid});
      expect_low("m_axi_wvalid_o", {7'b0, axi_req.w_valid});
      expect_low("m_axi_arvalid_o", {7'b0, axi_req.ar_valid});
      expect_low("m_axis_tvalid_o", {7'b0, axis.valid});
      expect_low("pps_out_ser_o", pps_out);
      expect_low("launch_ser_o", launch_word);
    end
    $display("gate reset: released after %0d cycles, %0d errors so far", ResetCycles, errors);

    // Release reset and check from the first cycle after it
    #0.3 rst_n = 1'b1;
    for (cycle = 1; cycle <= RunCycles; cycle++) begin
      @(posedge clk);
      #0.5 check_outputs();
      if (cycle % 100 == 0)
        $display("gate reset: cycle %0d, %0d unknown outputs so far", cycle, errors);
    end

    // Expect the APB port ready once the block has left reset
    if (pready !== 1'b1) begin
      errors++;
      $display("pready_o is %b after %0d cycles", pready, RunCycles);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors on the control outputs", errors);
    $finish;
  end

endmodule
