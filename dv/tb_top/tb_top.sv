// Jackdaw-DAS top-level testbench

module tb_top;
  import jd_pkg::*;
  import jd_regs_pkg::*;
  import jd_env_pkg::*;
  import jd_top_tests_pkg::*;

  tb_top_if bus ();

  // Block inputs
  logic [AdcLanes-1:0][AdcWidth-1:0] adc_x;
  logic [AdcLanes-1:0][AdcWidth-1:0] adc_y;
  logic [ApbAddrWidth-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth/8-1:0] pstrb;
  axi_rsp_t axi_rsp;
  logic tready;
  logic [SerBins-1:0] pps_ref;

  // Block outputs
  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;
  axi_req_t axi_req;
  axis_t axis;
  logic [SerBins-1:0] pps_out;
  logic [SerBins-1:0] launch_word;
  logic dac_sclk;
  logic dac_sync_n;
  logic dac_sdin;
  logic irq;

  tb_harness u_harness (
      .clk_i      (bus.clk),
      .rst_ni     (bus.rst_n),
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
      .tready_i   (tready),
      .pps_ref_i  (pps_ref),
      .pps_out_o  (pps_out),
      .launch_o   (launch_word),
      .dac_sclk_o (dac_sclk),
      .dac_sync_no(dac_sync_n),
      .dac_sdin_o (dac_sdin),
      .irq_o      (irq)
  );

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
