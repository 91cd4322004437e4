// Gauge filter and trace packer testbench

module tb_gauge;
  import jd_pkg::*;
  import jd_regs_pkg::*;
  import jd_env_pkg::*;
  import jd_gauge_pkg::*;

  logic clk;
  logic rst_n;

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

  jd_top dut (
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
      .dac_sclk_o     (dac_sclk),
      .dac_sync_no    (dac_sync_n),
      .dac_sdin_o     (dac_sdin),
      .irq_o          (irq)
  );

  // Clock of 1.875 ns
  initial clk = 1'b0;
  always begin
    #938 clk = 1'b1;
    #937 clk = 1'b0;
  end

  jd_env env;
  int unsigned seed;
  int unsigned ser_latency;
  int unsigned des_latency;
  longint unsigned max_cycles;
  int unsigned failures;
  string test_name;
  int unsigned arm_launch;

  string dump_dir;

  // Read snapshot of one burst, taken at its AR handshake
  typedef struct {
    longint unsigned cycle;
    record_t rec[32];
  } read_snap_t;

  read_snap_t reads[longint unsigned][$];
  longint unsigned reads_total;
  int unsigned writes_seen;

  // High-pass state prepared in memory after each write commit
  typedef enum {
    POKE_NONE,
    POKE_SATURATE,
    POKE_IMPULSE
  } poke_e;

  poke_e poke_mode;
  int poke_value[];
  bit poke_done[longint unsigned];
  longint unsigned poke_base;

  // Own carrier source in place of the synthesizer
  jd_tone_source tone;
  bit use_tone;

  // Port cycles that carried a full-scale converter code
  bit full_scale[longint unsigned];

  // Step the partners, watch the memory and drive the next inputs
  always @(posedge clk) begin
    if (env != null) begin
      if (rst_n && axi_req.ar_valid && env.mem.rsp.ar_ready) snapshot_read(axi_req.ar.addr, env.cycle + 1);
      env.tick(!rst_n, pready, prdata, pslverr, axi_req, axis, launch_word, pps_out);
      if (use_tone)
        for (int lane = 0; lane < AdcLanes; lane++) begin
          logic signed [AdcWidth-1:0] x, y;
          tone.sample(longint'(env.cycle) * SerBins + 4 * lane, x, y);
          env.adc_x[lane] = x;
          env.adc_y[lane] = y;
        end
      for (int lane = 0; lane < AdcLanes; lane++)
        if (env.adc_x[lane] == 14'h2000 || env.adc_x[lane] == 14'h1FFF || env.adc_y[lane] == 14'h2000 ||
            env.adc_y[lane] == 14'h1FFF)
          full_scale[env.cycle] = 1;
      prepare_writes();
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
      if (env.cycle >= max_cycles) begin
        $display("TEST FAILED: watchdog at cycle %0d", env.cycle);
        $finish;
      end
    end
  end

  `include "tb_gauge_tasks.svh"
  `include "tb_gauge_tests.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "gauge";
    if (!$value$plusargs("ser_latency=%d", ser_latency)) ser_latency = 11;
    if (!$value$plusargs("des_latency=%d", des_latency)) des_latency = 13;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd3_000_000;
    if (!$value$plusargs("dump_dir=%s", dump_dir)) dump_dir = "";
    $display("tb_gauge: test %s seed %0d", test_name, seed);
    env = new(seed, ser_latency, des_latency);
    tone = new();
    failures = 0;
    poke_mode = POKE_NONE;

    // Give the asynchronous reset a falling edge before the first clock edge
    rst_n = 1'b1;
    #100 rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    adc_x = '0;
    adc_y = '0;
    pps_ref = '0;
    axi_rsp = env.mem.rsp;
    tready = 1'b0;
    run_test(test_name);
    finish_test();
  end
endmodule
