// Design under test with the bench-side buses

// Block inputs, with the APB requester idle from the start
logic [AdcLanes-1:0][AdcWidth-1:0] adc_x;
logic [AdcLanes-1:0][AdcWidth-1:0] adc_y;
logic [ApbAddrWidth-1:0] paddr = '0;
logic psel = 1'b0;
logic penable = 1'b0;
logic pwrite = 1'b0;
logic [ApbDataWidth-1:0] pwdata = '0;
logic [ApbDataWidth/8-1:0] pstrb = '0;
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
logic [AdcLanes-1:0][AomDacWidth-1:0] aom_dac;
logic dac_sclk;
logic dac_sync_n;
logic dac_sdin;
logic irq;

// The including bench declares clk and rst_n and imports jd_pkg
jd_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .adc_x_i        (adc_x),
    .adc_y_i        (adc_y),
    .paddr_i        (paddr),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (3'b000),
    .pready_o       (pready),
    .prdata_o       (prdata),
    .pslverr_o      (pslverr),
    .m_axi_awid_o   (axi_req.aw.id),
    .m_axi_awaddr_o (axi_req.aw.addr),
    .m_axi_awlen_o  (axi_req.aw.len),
    .m_axi_awsize_o (axi_req.aw.size),
    .m_axi_awburst_o(axi_req.aw.burst),
    .m_axi_awlock_o (axi_req.aw.lock),
    .m_axi_awcache_o(axi_req.aw.cache),
    .m_axi_awprot_o (axi_req.aw.prot),
    .m_axi_awqos_o  (axi_req.aw.qos),
    .m_axi_awvalid_o(axi_req.aw_valid),
    .m_axi_awready_i(axi_rsp.aw_ready),
    .m_axi_wdata_o  (axi_req.w.data),
    .m_axi_wstrb_o  (axi_req.w.strb),
    .m_axi_wlast_o  (axi_req.w.last),
    .m_axi_wvalid_o (axi_req.w_valid),
    .m_axi_wready_i (axi_rsp.w_ready),
    .m_axi_bid_i    (axi_rsp.b_id),
    .m_axi_bresp_i  (axi_rsp.b_resp),
    .m_axi_bvalid_i (axi_rsp.b_valid),
    .m_axi_bready_o (axi_req.b_ready),
    .m_axi_arid_o   (axi_req.ar.id),
    .m_axi_araddr_o (axi_req.ar.addr),
    .m_axi_arlen_o  (axi_req.ar.len),
    .m_axi_arsize_o (axi_req.ar.size),
    .m_axi_arburst_o(axi_req.ar.burst),
    .m_axi_arlock_o (axi_req.ar.lock),
    .m_axi_arcache_o(axi_req.ar.cache),
    .m_axi_arprot_o (axi_req.ar.prot),
    .m_axi_arqos_o  (axi_req.ar.qos),
    .m_axi_arvalid_o(axi_req.ar_valid),
    .m_axi_arready_i(axi_rsp.ar_ready),
    .m_axi_rid_i    (axi_rsp.r_id),
    .m_axi_rdata_i  (axi_rsp.r_data),
    .m_axi_rresp_i  (axi_rsp.r_resp),
    .m_axi_rlast_i  (axi_rsp.r_last),
    .m_axi_rvalid_i (axi_rsp.r_valid),
    .m_axi_rready_o (axi_req.r_ready),
    .m_axis_tdata_o (axis.data),
    .m_axis_tkeep_o (axis.keep),
    .m_axis_tlast_o (axis.last),
    .m_axis_tvalid_o(axis.valid),
    .m_axis_tready_i(tready),
    .pps_ref_des_i  (pps_ref),
    .pps_out_ser_o  (pps_out),
    .launch_ser_o   (launch_word),
    .aom_dac_o      (aom_dac),
    .dac_sclk_o     (dac_sclk),
    .dac_sync_no    (dac_sync_n),
    .dac_sdin_o     (dac_sdin),
    .irq_o          (irq)
);
