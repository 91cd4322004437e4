// Jackdaw-DAS top level

module jd_top
  import jd_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,

    // Converters
    input  logic [AdcLanes-1:0][AdcWidth-1:0]      adc_x_i,
    input  logic [AdcLanes-1:0][AdcWidth-1:0]      adc_y_i,

    // APB4 slave
    input  logic [ApbAddrWidth-1:0]                paddr_i,
    input  logic                                   psel_i,
    input  logic                                   penable_i,
    input  logic                                   pwrite_i,
    input  logic [ApbDataWidth-1:0]                pwdata_i,
    input  logic [ApbDataWidth/8-1:0]              pstrb_i,
    input  logic [2:0]                             pprot_i,
    output logic                                   pready_o,
    output logic [ApbDataWidth-1:0]                prdata_o,
    output logic                                   pslverr_o,

    // AXI4 manager, write address
    output logic [AxiIdWidth-1:0]                  m_axi_awid_o,
    output logic [AxiAddrWidth-1:0]                m_axi_awaddr_o,
    output logic [7:0]                             m_axi_awlen_o,
    output logic [2:0]                             m_axi_awsize_o,
    output logic [1:0]                             m_axi_awburst_o,
    output logic                                   m_axi_awlock_o,
    output logic [3:0]                             m_axi_awcache_o,
    output logic [2:0]                             m_axi_awprot_o,
    output logic [3:0]                             m_axi_awqos_o,
    output logic                                   m_axi_awvalid_o,
    input  logic                                   m_axi_awready_i,

    // AXI4 manager, write data
    output logic [AxiDataWidth-1:0]                m_axi_wdata_o,
    output logic [AxiDataWidth/8-1:0]              m_axi_wstrb_o,
    output logic                                   m_axi_wlast_o,
    output logic                                   m_axi_wvalid_o,
    input  logic                                   m_axi_wready_i,

    // AXI4 manager, write response
    input  logic [AxiIdWidth-1:0]                  m_axi_bid_i,
    input  logic [1:0]                             m_axi_bresp_i,
    input  logic                                   m_axi_bvalid_i,
    output logic                                   m_axi_bready_o,

    // AXI4 manager, read address
    output logic [AxiIdWidth-1:0]                  m_axi_arid_o,
    output logic [AxiAddrWidth-1:0]                m_axi_araddr_o,
    output logic [7:0]                             m_axi_arlen_o,
    output logic [2:0]                             m_axi_arsize_o,
    output logic [1:0]                             m_axi_arburst_o,
    output logic                                   m_axi_arlock_o,
    output logic [3:0]                             m_axi_arcache_o,
    output logic [2:0]                             m_axi_arprot_o,
    output logic [3:0]                             m_axi_arqos_o,
    output logic                                   m_axi_arvalid_o,
    input  logic                                   m_axi_arready_i,

    // AXI4 manager, read data
    input  logic [AxiIdWidth-1:0]                  m_axi_rid_i,
    input  logic [AxiDataWidth-1:0]                m_axi_rdata_i,
    input  logic [1:0]                             m_axi_rresp_i,
    input  logic                                   m_axi_rlast_i,
    input  logic                                   m_axi_rvalid_i,
    output logic                                   m_axi_rready_o,

    // Trace stream
    output logic [AxisDataWidth-1:0]               m_axis_tdata_o,
    output logic [AxisKeepWidth-1:0]               m_axis_tkeep_o,
    output logic                                   m_axis_tlast_o,
    output logic                                   m_axis_tvalid_o,
    input  logic                                   m_axis_tready_i,

    // Timing
    input  logic [SerBins-1:0]                     pps_ref_des_i,
    output logic [SerBins-1:0]                     pps_out_ser_o,
    output logic [SerBins-1:0]                     launch_ser_o,
    output logic [AdcLanes-1:0][AomDacWidth-1:0]   aom_dac_o,
    output logic                                   dac_sclk_o,
    output logic                                   dac_sync_no,
    output logic                                   dac_sdin_o,

    output logic                                   irq_o
);

  logic rst_n;

  ring_t ring;
  ring_idx_t ring_cur_idx;
  logic enable;

  cap_regs_t cap_regs;
  cap_status_t cap_status;
  cap_events_t cap_events;
  cap_desc_t cap_desc;
  logic cap_idle;
  logic odd_cycle;
  adc_beat_t adc_beat;

  coef_wr_t coef_wr;
  dc_bin_t dc_bin;
  logic dc_unsettled;
  logic [AdcLanes-1:0][PhaseWidth-1:0] nco_phase;

  launch_regs_t launch_regs;
  h_wr_t h_wr;
  dc_bin_t pc_bin;
  logic [CompSets-1:0] comp_busy;
  logic comp_idle;
  comp_events_t comp_events;

  rec_req_t rec_req;
  rec_rsp_t rec_rsp;
  rec_wr_t rec_wr;
  demod_bin_t dm_bin;
  demod_events_t demod_events;

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  stream_events_t stream_events;
  logic stream_idle;

  gauge_bin_t gf_bin;
  pulse_counts_t pulse_counts;

  axis_t axis;
  packer_events_t packer_events;
  logic packer_idle;

  tb_regs_t tb_regs;
  step_t sw_step;
  step_t servo_step;
  step_t step_applied;
  step_t step_notice;
  logic step_busy;
  tai_t tai_time;
  logic [NsWidth-1:0] ref_phase_ns;
  logic [FracWidth-1:0] ref_phase_frac;

  sched_cmd_t sched_cmd;
  sched_status_t sched_status;
  sched_events_t sched_events;
  launch_t launch;
  launch_t gen_launch;
  logic gen_cancel;
  launch_desc_t launch_desc;

  servo_regs_t servo_regs;
  servo_status_t servo_status;
  servo_events_t servo_events;

  // Reset release
  jd_rst_sync u_rst_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Sample path
  jd_adc_capture u_adc_capture (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .adc_x_i(adc_x_i),
      .adc_y_i(adc_y_i),
      .cap_regs_i(cap_regs),
      .launch_regs_i(launch_regs),
      .ring_i(ring),
      .launch_i(launch),
      .adc_o(adc_beat),
      .cap_desc_o(cap_desc),
      .cap_status_o(cap_status),
      .cap_events_o(cap_events),
      .odd_cycle_o(odd_cycle),
      .idle_o(cap_idle)
  );

  jd_downconverter u_downconverter (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .adc_i(adc_beat),
      .ring_i(ring),
      .coef_wr_i(coef_wr),
      .dc_o(dc_bin),
      .dc_unsettled_o(dc_unsettled),
      .nco_phase_o(nco_phase)
  );

  jd_pulse_compress u_pulse_compress (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .launch_regs_i(launch_regs),
      .odd_cycle_i(odd_cycle),
      .ring_i(ring),
      .dc_i(dc_bin),
      .dc_unsettled_i(dc_unsettled),
      .h_wr_i(h_wr),
      .pc_o(pc_bin),
      .comp_busy_o(comp_busy),
      .comp_events_o(comp_events),
      .idle_o(comp_idle)
  );

  jd_phase_demod u_phase_demod (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .dc_i(pc_bin),
      .ring_i(ring),
      .rec_req_o(rec_req),
      .rec_rsp_i(rec_rsp),
      .dm_o(dm_bin),
      .demod_events_o(demod_events)
  );

  jd_state_streamer u_state_streamer (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .enable_i(enable),
      .ring_i(ring),
      .rec_req_i(rec_req),
      .rec_rsp_o(rec_rsp),
      .rec_wr_i(rec_wr),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .stream_events_o(stream_events),
      .idle_o(stream_idle)
  );

  jd_gauge_filter u_gauge_filter (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .dm_i(dm_bin),
      .ring_i(ring),
      .rec_wr_o(rec_wr),
      .gf_o(gf_bin),
      .pulse_counts_o(pulse_counts)
  );

  jd_trace_packer u_trace_packer (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .gf_i(gf_bin),
      .pulse_counts_i(pulse_counts),
      .launch_regs_i(launch_regs),
      .ring_i(ring),
      .launch_desc_i(launch_desc),
      .cap_desc_i(cap_desc),
      .axis_o(axis),
      .axis_ready_i(m_axis_tready_i),
      .packer_events_o(packer_events),
      .idle_o(packer_idle)
  );

  // Timing
  jd_time_base u_time_base (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .tb_regs_i(tb_regs),
      .sw_step_i(sw_step),
      .servo_step_i(servo_step),
      .time_o(tai_time),
      .step_o(step_applied),
      .step_notice_o(step_notice),
      .ref_phase_ns_o(ref_phase_ns),
      .ref_phase_frac_o(ref_phase_frac),
      .step_busy_o(step_busy),
      .pps_out_ser_o(pps_out_ser_o)
  );

  jd_pps_servo u_pps_servo (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .pps_ref_des_i(pps_ref_des_i),
      .time_i(tai_time),
      .ref_phase_ns_i(ref_phase_ns),
      .ref_phase_frac_i(ref_phase_frac),
      .tb_regs_i(tb_regs),
      .servo_regs_i(servo_regs),
      .servo_step_o(servo_step),
      .servo_status_o(servo_status),
      .servo_events_o(servo_events),
      .dac_sclk_o(dac_sclk_o),
      .dac_sync_no(dac_sync_no),
      .dac_sdin_o(dac_sdin_o)
  );

  jd_pulse_scheduler u_pulse_scheduler (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .time_i(tai_time),
      .step_i(step_applied),
      .step_notice_i(step_notice),
      .tb_regs_i(tb_regs),
      .launch_regs_i(launch_regs),
      .sched_cmd_i(sched_cmd),
      .ring_i(ring),
      .ring_cur_idx_i(ring_cur_idx),
      .servo_status_i(servo_status),
      .launch_ser_o(launch_ser_o),
      .launch_o(launch),
      .gen_launch_o(gen_launch),
      .gen_cancel_o(gen_cancel),
      .launch_desc_o(launch_desc),
      .sched_status_o(sched_status),
      .sched_events_o(sched_events)
  );

  jd_chirp_gen u_chirp_gen (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .launch_regs_i(launch_regs),
      .tb_regs_i(tb_regs),
      .ring_i(ring),
      .gen_launch_i(gen_launch),
      .gen_cancel_i(gen_cancel),
      .nco_phase_i(nco_phase),
      .aom_dac_o(aom_dac_o)
  );

  // Registers
  jd_control u_control (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .pready_o(pready_o),
      .prdata_o(prdata_o),
      .pslverr_o(pslverr_o),
      .ring_o(ring),
      .ring_cur_idx_o(ring_cur_idx),
      .enable_o(enable),
      .cap_regs_o(cap_regs),
      .cap_status_i(cap_status),
      .cap_events_i(cap_events),
      .cap_idle_i(cap_idle),
      .coef_wr_o(coef_wr),
      .launch_regs_o(launch_regs),
      .h_wr_o(h_wr),
      .comp_busy_i(comp_busy),
      .comp_idle_i(comp_idle),
      .comp_events_i(comp_events),
      .demod_events_i(demod_events),
      .stream_events_i(stream_events),
      .stream_idle_i(stream_idle),
      .packer_events_i(packer_events),
      .packer_idle_i(packer_idle),
      .tb_regs_o(tb_regs),
      .sw_step_o(sw_step),
      .step_busy_i(step_busy),
      .time_i(tai_time),
      .sched_cmd_o(sched_cmd),
      .launch_i(launch),
      .sched_status_i(sched_status),
      .sched_events_i(sched_events),
      .servo_regs_o(servo_regs),
      .servo_status_i(servo_status),
      .servo_events_i(servo_events),
      .irq_o(irq_o)
  );

  // AXI4 write address
  assign m_axi_awid_o = axi_req.aw.id;
  assign m_axi_awaddr_o = axi_req.aw.addr;
  assign m_axi_awlen_o = axi_req.aw.len;
  assign m_axi_awsize_o = axi_req.aw.size;
  assign m_axi_awburst_o = axi_req.aw.burst;
  assign m_axi_awlock_o = axi_req.aw.lock;
  assign m_axi_awcache_o = axi_req.aw.cache;
  assign m_axi_awprot_o = axi_req.aw.prot;
  assign m_axi_awqos_o = axi_req.aw.qos;
  assign m_axi_awvalid_o = axi_req.aw_valid;

  // AXI4 write data and response
  assign m_axi_wdata_o = axi_req.w.data;
  assign m_axi_wstrb_o = axi_req.w.strb;
  assign m_axi_wlast_o = axi_req.w.last;
  assign m_axi_wvalid_o = axi_req.w_valid;
  assign m_axi_bready_o = axi_req.b_ready;

  // AXI4 read address and data
  assign m_axi_arid_o = axi_req.ar.id;
  assign m_axi_araddr_o = axi_req.ar.addr;
  assign m_axi_arlen_o = axi_req.ar.len;
  assign m_axi_arsize_o = axi_req.ar.size;
  assign m_axi_arburst_o = axi_req.ar.burst;
  assign m_axi_arlock_o = axi_req.ar.lock;
  assign m_axi_arcache_o = axi_req.ar.cache;
  assign m_axi_arprot_o = axi_req.ar.prot;
  assign m_axi_arqos_o = axi_req.ar.qos;
  assign m_axi_arvalid_o = axi_req.ar_valid;
  assign m_axi_rready_o = axi_req.r_ready;

  // AXI4 responses
  assign axi_rsp.aw_ready = m_axi_awready_i;
  assign axi_rsp.w_ready = m_axi_wready_i;
  assign axi_rsp.b_valid = m_axi_bvalid_i;
  assign axi_rsp.b_id = m_axi_bid_i;
  assign axi_rsp.b_resp = m_axi_bresp_i;
  assign axi_rsp.ar_ready = m_axi_arready_i;
  assign axi_rsp.r_valid = m_axi_rvalid_i;
  assign axi_rsp.r_id = m_axi_rid_i;
  assign axi_rsp.r_data = m_axi_rdata_i;
  assign axi_rsp.r_resp = m_axi_rresp_i;
  assign axi_rsp.r_last = m_axi_rlast_i;

  // Trace stream
  assign m_axis_tdata_o = axis.data;
  assign m_axis_tkeep_o = axis.keep;
  assign m_axis_tlast_o = axis.last;
  assign m_axis_tvalid_o = axis.valid;

endmodule
