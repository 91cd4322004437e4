// Register test at the top level

module tb_regs;
  import jd_pkg::*;

  `include "tb_regs_common.svh"

  // Device under test at the top level
  logic [AxiDataWidth-1:0] rdata_zero = '0;
  logic [7:0] unused_ser;
  logic [7:0] unused_launch;
  logic [3:0] unused_axi_id[2];
  logic [AxiAddrWidth-1:0] unused_axi_addr[2];
  logic [7:0] unused_axi_len[2];
  logic [2:0] unused_axi_size[2];
  logic [1:0] unused_axi_burst[2];
  logic unused_axi_lock[2];
  logic [3:0] unused_axi_cache[2];
  logic [2:0] unused_axi_prot[2];
  logic [3:0] unused_axi_qos[2];
  logic unused_axi_valid[2];
  logic [AxiDataWidth-1:0] unused_wdata;
  logic [AxiDataWidth/8-1:0] unused_wstrb;
  logic unused_wlast;
  logic unused_wvalid;
  logic unused_bready;
  logic unused_rready;
  logic [AxisDataWidth-1:0] unused_tdata;
  logic [AxisKeepWidth-1:0] unused_tkeep;
  logic unused_tlast;
  logic unused_tvalid;
  logic unused_dac[3];

  jd_top u_top (
      .clk_i(clk),
      .rst_ni(rst_n),
      .adc_x_i('0),
      .adc_y_i('0),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(3'b000),
      .pready_o(dut_pready),
      .prdata_o(dut_prdata),
      .pslverr_o(dut_pslverr),
      .m_axi_awid_o(unused_axi_id[0]),
      .m_axi_awaddr_o(unused_axi_addr[0]),
      .m_axi_awlen_o(unused_axi_len[0]),
      .m_axi_awsize_o(unused_axi_size[0]),
      .m_axi_awburst_o(unused_axi_burst[0]),
      .m_axi_awlock_o(unused_axi_lock[0]),
      .m_axi_awcache_o(unused_axi_cache[0]),
      .m_axi_awprot_o(unused_axi_prot[0]),
      .m_axi_awqos_o(unused_axi_qos[0]),
      .m_axi_awvalid_o(unused_axi_valid[0]),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o(unused_wdata),
      .m_axi_wstrb_o(unused_wstrb),
      .m_axi_wlast_o(unused_wlast),
      .m_axi_wvalid_o(unused_wvalid),
      .m_axi_wready_i(1'b0),
      .m_axi_bid_i('0),
      .m_axi_bresp_i('0),
      .m_axi_bvalid_i(1'b0),
      .m_axi_bready_o(unused_bready),
      .m_axi_arid_o(unused_axi_id[1]),
      .m_axi_araddr_o(unused_axi_addr[1]),
      .m_axi_arlen_o(unused_axi_len[1]),
      .m_axi_arsize_o(unused_axi_size[1]),
      .m_axi_arburst_o(unused_axi_burst[1]),
      .m_axi_arlock_o(unused_axi_lock[1]),
      .m_axi_arcache_o(unused_axi_cache[1]),
      .m_axi_arprot_o(unused_axi_prot[1]),
      .m_axi_arqos_o(unused_axi_qos[1]),
      .m_axi_arvalid_o(unused_axi_valid[1]),
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i('0),
      .m_axi_rdata_i(rdata_zero),
      .m_axi_rresp_i('0),
      .m_axi_rlast_i(1'b0),
      .m_axi_rvalid_i(1'b0),
      .m_axi_rready_o(unused_rready),
      .m_axis_tdata_o(unused_tdata),
      .m_axis_tkeep_o(unused_tkeep),
      .m_axis_tlast_o(unused_tlast),
      .m_axis_tvalid_o(unused_tvalid),
      .m_axis_tready_i(1'b1),
      .pps_ref_des_i('0),
      .pps_out_ser_o(unused_ser),
      .launch_ser_o(unused_launch),
      .dac_sclk_o(unused_dac[0]),
      .dac_sync_no(unused_dac[1]),
      .dac_sdin_o(unused_dac[2]),
      .irq_o(dut_irq)
  );

  `include "tb_regs_checks.svh"
  `include "tb_regs_top.svh"

  // Compare the header with the register document
  task automatic check_doc();
    string path;
    int mismatches;
    $display("tb_regs: header against the register document");
    if (!$value$plusargs("regs_doc=%s", path)) begin
      fail("no register document given (+regs_doc)");
      return;
    end
    check_eq("trace magic in the header", jd_const("JD_TRACE_MAGIC"), 32'(TraceMagic));
    check_eq("trace version in the header", jd_const("JD_TRACE_VERSION"), 32'(TraceVersion));
    check_eq("invalid sample code in the header", jd_const("JD_TRACE_INVALID_SAMPLE"),
             32'(unsigned'(InvalidCode)));
    mismatches = jd_doc_check(path);
    checks++;
    if (mismatches < 0) fail($sformatf("register document %s not read", path));
    else if (mismatches > 0) fail($sformatf("%0d header mismatches with %s", mismatches, path));
  endtask

  // Run the test
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_regs: seed %0d, %0d registers in the header", seed, jd_reg_count());
    run_top();
    check_doc();
    if (jd_lookup_errors() != 0) fail("header lookups failed");
    $display("tb_regs: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
