// Gate-level reset check

`timescale 1ns / 1ps

module tb_gate_reset;
  import jd_pkg::*;

  localparam int unsigned ResetCycles = 20;
  localparam int unsigned RunCycles = 400;
  localparam real HalfPeriod = 0.9375;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [AdcLanes-1:0][AdcWidth-1:0] adc_x = '0;
  logic [AdcLanes-1:0][AdcWidth-1:0] adc_y = '0;
  logic [ApbAddrWidth-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbDataWidth-1:0] pwdata = '0;
  logic [ApbDataWidth/8-1:0] pstrb = '0;
  axi_rsp_t axi_rsp;
  wire pready;
  wire [ApbDataWidth-1:0] prdata;
  wire pslverr;
  axi_req_t axi_req;
  axis_t axis;
  wire [SerBins-1:0] pps_out;
  wire [SerBins-1:0] launch;
  wire dac_sclk;
  wire dac_sync_n;
  wire dac_sdin;
  wire irq;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  tb_harness u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .adc_x_i    (adc_x),
      .adc_y_i    (adc_y),
      .paddr_i    (paddr),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pready_o   (pready),
      .prdata_o   (prdata),
      .pslverr_o  (pslverr),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp),
      .axis_o     (axis),
      .tready_i   (1'b1),
      .pps_ref_i  ('0),
      .pps_out_o  (pps_out),
      .launch_o   (launch),
      .dac_sclk_o (dac_sclk),
      .dac_sync_no(dac_sync_n),
      .dac_sdin_o (dac_sdin),
      .irq_o      (irq)
  );

  // Accept every address and data beat and return no response
  initial begin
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
    check("launch_ser_o", launch);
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
      expect_low("launch_ser_o", launch);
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
