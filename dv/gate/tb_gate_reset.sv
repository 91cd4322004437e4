// Gate-level reset check

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam int unsigned AdcBits = 2 * 14;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxisDataWidth = 128;
  localparam int unsigned SerBins = 8;
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned RunCycles = 400;
  localparam real HalfPeriod = 0.9375;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [AdcBits-1:0] adc_x = '0;
  logic [AdcBits-1:0] adc_y = '0;
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire [AxiIdWidth-1:0] awid;
  wire [AxiAddrWidth-1:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire awlock;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire [3:0] awqos;
  wire awvalid;
  wire [AxiDataWidth-1:0] wdata;
  wire [AxiDataWidth/8-1:0] wstrb;
  wire wlast;
  wire wvalid;
  wire bready;
  wire [AxiIdWidth-1:0] arid;
  wire [AxiAddrWidth-1:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire arlock;
  wire [3:0] arcache;
  wire [2:0] arprot;
  wire [3:0] arqos;
  wire arvalid;
  wire rready;
  wire [AxisDataWidth-1:0] tdata;
  wire [AxisDataWidth/8-1:0] tkeep;
  wire tlast;
  wire tvalid;
  wire [SerBins-1:0] pps_out;
  wire [SerBins-1:0] launch;
  wire dac_sclk;
  wire dac_sync_n;
  wire dac_sdin;
  wire irq;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  jd_top u_top (
      .clk_i(clk),
      .rst_ni(rst_n),
      .adc_x_i(adc_x),
      .adc_y_i(adc_y),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .m_axi_awid_o(awid),
      .m_axi_awaddr_o(awaddr),
      .m_axi_awlen_o(awlen),
      .m_axi_awsize_o(awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o(awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o(awprot),
      .m_axi_awqos_o(awqos),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_wdata_o(wdata),
      .m_axi_wstrb_o(wstrb),
      .m_axi_wlast_o(wlast),
      .m_axi_wvalid_o(wvalid),
      .m_axi_wready_i(1'b1),
      .m_axi_bid_i('0),
      .m_axi_bresp_i(2'b00),
      .m_axi_bvalid_i(1'b0),
      .m_axi_bready_o(bready),
      .m_axi_arid_o(arid),
      .m_axi_araddr_o(araddr),
      .m_axi_arlen_o(arlen),
      .m_axi_arsize_o(arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o(arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o(arprot),
      .m_axi_arqos_o(arqos),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_rid_i('0),
      .m_axi_rdata_i('0),
      .m_axi_rresp_i(2'b00),
      .m_axi_rlast_i(1'b0),
      .m_axi_rvalid_i(1'b0),
      .m_axi_rready_o(rready),
      .m_axis_tdata_o(tdata),
      .m_axis_tkeep_o(tkeep),
      .m_axis_tlast_o(tlast),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(1'b1),
      .pps_ref_des_i('0),
      .pps_out_ser_o(pps_out),
      .launch_ser_o(launch),
      .dac_sclk_o(dac_sclk),
      .dac_sync_no(dac_sync_n),
      .dac_sdin_o(dac_sdin),
      .irq_o(irq)
  );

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
    check("m_axi_awvalid_o", {7'b0, awvalid});
    check("m_axi_wvalid_o", {7'b0, wvalid});
    check("m_axi_bready_o", {7'b0, bready});
    check("m_axi_arvalid_o", {7'b0, arvalid});
    check("m_axi_rready_o", {7'b0, rready});
    check("m_axis_tvalid_o", {7'b0, tvalid});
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
      expect_low("m_axi_awvalid_o", {7'b0, awvalid});
      expect_low("m_axi_wvalid_o", {7'b0, wvalid});
      expect_low("m_axi_arvalid_o", {7'b0, arvalid});
      expect_low("m_axis_tvalid_o", {7'b0, tvalid});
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
