// Control and status registers

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_control (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [jd_pkg::ApbAddrWidth-1:0]       paddr_i,
    input  logic                                  psel_i,
    input  logic                                  penable_i,
    input  logic                                  pwrite_i,
    input  logic [jd_pkg::ApbDataWidth-1:0]       pwdata_i,
    input  logic [jd_pkg::ApbDataWidth/8-1:0]     pstrb_i,
    input  logic [2:0]                            pprot_i,
    output logic                                  pready_o,
    output logic [jd_pkg::ApbDataWidth-1:0]       prdata_o,
    output logic                                  pslverr_o,
    output jd_pkg::ring_t                         ring_o,
    output jd_pkg::ring_idx_t                     ring_cur_idx_o,
    output logic                                  enable_o,
    output jd_pkg::cap_regs_t                     cap_regs_o,
    input  jd_pkg::cap_status_t                   cap_status_i,
    input  jd_pkg::cap_events_t                   cap_events_i,
    input  logic                                  cap_idle_i,
    output jd_pkg::coef_wr_t                      coef_wr_o,
    output jd_pkg::launch_regs_t                  launch_regs_o,
    output jd_pkg::h_wr_t                         h_wr_o,
    input  logic [jd_pkg::CompSets-1:0]           comp_busy_i,
    input  logic                                  comp_idle_i,
    input  jd_pkg::comp_events_t                  comp_events_i,
    input  jd_pkg::demod_events_t                 demod_events_i,
    input  jd_pkg::stream_events_t                stream_events_i,
    input  logic                                  stream_idle_i,
    input  jd_pkg::packer_events_t                packer_events_i,
    input  logic                                  packer_idle_i,
    output jd_pkg::tb_regs_t                      tb_regs_o,
    output jd_pkg::step_t                         sw_step_o,
    input  logic                                  step_busy_i,
    input  jd_pkg::tai_t                          time_i,
    output jd_pkg::sched_cmd_t                    sched_cmd_o,
    input  jd_pkg::launch_t                       launch_i,
    input  jd_pkg::sched_status_t                 sched_status_i,
    input  jd_pkg::sched_events_t                 sched_events_i,
    output jd_pkg::servo_regs_t                   servo_regs_o,
    input  jd_pkg::servo_status_t                 servo_status_i,
    input  jd_pkg::servo_events_t                 servo_events_i,
    output logic                                  irq_o
);

  import jd_pkg::*;
  import jd_ctrl_pkg::*;

`ifndef SYNTHESIS
  `define JD_CTRL_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");
`else
  `define JD_CTRL_ASSERT(name, prop)
`endif

  localparam int unsigned CoefAddrWidth = 10;
  localparam int unsigned CoefIndexWidth = 9;
  localparam int unsigned IdleCountWidth = $clog2(IdleHoldCycles + 1);
  localparam int unsigned ArmAnswerCycles = 16;

  // APB transfer state
  logic ready_q;
  logic capture;
  logic access;
  logic write_en;
  reg_addr_t addr_q;
  reg_data_t rdata_q;
  logic [NumCounters-1:0] counter_read_q;
  logic error_q;
  logic write_ok_q;
  logic arm_refuse_q;
  refusal_t refusal_q;
  logic [ApbAddrWidth+RefusalAddrLsb-1:0] write_refusal_q;

  // Register storage
  reg_data_t [NumRw-1:0] rw_q;
  logic [CoefAddrWidth-1:0] coef_addr_q;
  logic [NumIrqs-1:0] irq_status_q;
  logic irq_q;
  logic idle_q;
  logic drain_q;
  logic [IdleCountWidth-1:0] idle_count_q;
  logic launched_valid_q;
  logic launched_set_q;
  logic arm_wait_q;
  tai_t time_latch_q;
  tai_t ref_ts_latch_q;

  // Command pulses
  coef_wr_t coef_wr_q;
  logic step_q;
  logic disarm_q;
  logic tp_clear_q;
  logic dac_write_q;

  // Setup decode
  logic [NumFixed-1:0] fixed_hit;
  logic [NumRw-1:0] rw_hit;
  logic [NumCounters-1:0] counter_hit;
  reg_data_t [NumFixed-1:0] fixed_data;
  reg_data_t read_data;
  logic read_hit;
  logic shadow_hit;
  logic addend_hit;
  logic latency_hit;
  logic dac_latency_hit;
  logic step_hit;
  logic step_zero;
  logic loop_en;
  logic timing_frozen;
  refusal_t timing_refusal;
  logic write_error;
  logic arm_refuse;
  logic step_busy;
  logic coef_set_in_use;
  logic [HAddrWidth:0] h_addr;
  logic [CompSets-1:0] comp_set_busy;
  logic h_set_in_use;
  logic mode_refuse;
  logic chirp;
  logic [4:0] cmd_bits;
  logic [NumCounters-1:0][CountWidth-1:0] count;
  reg_data_t count_data;

  // Access actions
  reg_data_t byte_mask;
  reg_data_t write_bits;
  logic [4:0] cmd;
  logic shadow_write;
  logic mode_write;
  logic enable_clear;
  logic cancel;
  logic [NumCounters-1:0] counter_event;
  logic [NumCounters-1:0] counter_clear;
  logic [NumIrqs-1:0] irq_event;
  logic [NumIrqs-1:0] irq_clear;
  logic [NumIrqs-1:0] irq_status_d;
  logic [NumIrqs-1:0] irq_enable_d;
  logic idle_now;
  logic idle_restart;
  logic [IdleCountWidth-1:0] idle_count_d;
  logic idle_d;

  // Ring side
  cfg_t shadow;
  logic apply_pending;
  logic arm_busy;
  logic active_mf_set;
  logic active_comp_set;
  logic [15:0] apply_status;
  logic applied;
  logic rejected;
  logic arm_refused;
  logic sched_arm;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, servo_status_i.ts_valid, launch_i.ser_bin};

  // Accept no transfer until reset has been released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign capture  = psel_i && (!penable_i || !ready_q);
  assign access   = psel_i && penable_i && ready_q;
  assign write_en = access && pwrite_i && write_ok_q;

  // Keep command bits of strobed lanes only
  assign cmd_bits = pstrb_i[0] ? pwdata_i[4:0] : '0;

  // Decode the address one-hot in the setup cycle
  always_comb begin
    for (int unsigned i = 0; i < NumFixed; i++) begin
      fixed_hit[i] = paddr_i == FixedAddr[i];
    end
    for (int unsigned i = 0; i < NumRw; i++) begin
      rw_hit[i] = paddr_i == RwTable[i].addr;
    end
    for (int unsigned i = 0; i < NumCounters; i++) begin
      counter_hit[i] = paddr_i == AddrCounterBase + reg_addr_t'(4 * i);
    end
  end

  assign read_hit = |fixed_hit || |rw_hit || |counter_hit;

  // Gather the registers outside the read-write table
  always_comb begin
    fixed_data = '0;
    fixed_data[RdId] = IdValue;
    fixed_data[RdVersion] = VersionValue;
    fixed_data[RdStatus][0] = idle_q;
    fixed_data[RdStatus][1] = rw_q[RwCtrl][0];
    fixed_data[RdStatus][2] = sched_status_i.armed;
    fixed_data[RdStatus][3] = apply_pending;
    fixed_data[RdStatus][4] = servo_status_i.locked;
    fixed_data[RdStatus][5] = servo_status_i.holdover;
    fixed_data[RdStatus][6] = servo_status_i.ref_lost;
    fixed_data[RdStatus][7] = cap_status_i.tp_lock_x;
    fixed_data[RdStatus][8] = cap_status_i.tp_lock_y;
    fixed_data[RdStatus][9] = active_mf_set;
    fixed_data[RdStatus][10] = step_busy;
    fixed_data[RdStatus][11] = servo_status_i.dac_busy;
    fixed_data[RdStatus][12] = chirp;
    fixed_data[RdStatus][13] = active_comp_set;
    fixed_data[RdStatus][15:14] = comp_set_busy;
    fixed_data[RdIrqStatus] = 32'(irq_status_q);
    fixed_data[RdApplyStatus] = 32'(apply_status);
    fixed_data[RdPulseIndexLo] = sched_status_i.pulse_index[31:0];
    fixed_data[RdPulseIndexHi] = 32'(sched_status_i.pulse_index[47:32]);
    fixed_data[RdTimeSecLo] = time_i.sec[31:0];
    fixed_data[RdTimeSecHi] = 32'(time_latch_q.sec[SecWidth-1:32]);
    fixed_data[RdTimeNs] = 32'(time_latch_q.ns);
    fixed_data[RdTimeFrac] = time_latch_q.frac;
    fixed_data[RdRefTsSecLo] = servo_status_i.ref_ts.sec[31:0];
    fixed_data[RdRefTsSecHi] = 32'(ref_ts_latch_q.sec[SecWidth-1:32]);
    fixed_data[RdRefTsNs] = 32'(ref_ts_latch_q.ns);
    fixed_data[RdRefTsFrac] = ref_ts_latch_q.frac;
    fixed_data[RdPhaseErr] = unsigned'(servo_status_i.phase_err);
    fixed_data[RdDacAvg] = 32'(servo_status_i.dac_avg);
    fixed_data[RdTpErrX] = cap_status_i.tp_err_x;
    fixed_data[RdTpErrY] = cap_status_i.tp_err_y;
    fixed_data[RdCoefAddr] = 32'(coef_addr_q);
    fixed_data[RdWriteRefusal] = 32'(write_refusal_q);
    fixed_data[RdHAddr] = 32'(h_addr);
  end

  // Select the read data with an AND-OR tree
  always_comb begin
    read_data = '0;
    for (int unsigned i = 0; i < NumFixed; i++) begin
      read_data = read_data | (fixed_data[i] & {ApbDataWidth{fixed_hit[i]}});
    end
    for (int unsigned i = 0; i < NumRw; i++) begin
      read_data = read_data | (rw_q[i] & {ApbDataWidth{rw_hit[i]}});
    end
  end

  // Refuse an ARM that cannot start
  assign arm_refuse = cmd_bits[CmdArm]
      && (!rw_q[RwCtrl][0] || sched_status_i.armed || arm_busy || arm_wait_q);

  // Count a step request as busy until the time base has taken it. The time base raises its own
  // flag one cycle after it takes a request, and a servo step can hold it off for up to 63 cycles.
  assign step_busy = step_busy_i || step_q;

  // Protect the sets of the last launched pulse and of the next pulse until the drain is over
  assign coef_set_in_use = (rw_q[RwCtrl][0] || !idle_q)
      && (coef_addr_q[CoefIndexWidth] == active_mf_set
      || (launched_valid_q && coef_addr_q[CoefIndexWidth] == launched_set_q));

  // Refuse a compressor coefficient into a set that a pulse can still read, and a mode change
  // while a pulse can still be in the sample path
  assign h_set_in_use = comp_set_busy[h_addr[HAddrWidth]];
  assign mode_refuse = rw_q[RwCtrl][0] || !idle_q;

  // Find writes that must be refused
  always_comb begin
    shadow_hit = 1'b0;
    for (int unsigned i = 0; i < NumRw; i++) begin
      shadow_hit = shadow_hit || (rw_hit[i] && RwTable[i].shadow);
    end
  end

  // Freeze the time base rates and latencies from ARM until the scheduler is disarmed, keep
  // the time and its rates still under a running loop except for whole-second steps, and keep
  // the addend of a step in progress
  assign addend_hit = rw_hit[RwAddendNs] || rw_hit[RwAddendFrac];
  assign latency_hit = rw_hit[RwSerLatency] || rw_hit[RwDesLatency];
  assign dac_latency_hit = rw_hit[RwDacLatency];
  assign step_hit = fixed_hit[RdCmd] && cmd_bits[CmdStep];
  assign step_zero = rw_q[RwStepNs] == '0 && rw_q[RwStepFrac] == '0;
  assign loop_en = rw_q[RwServoCtrl][0];
  assign timing_frozen = sched_status_i.armed || arm_busy || arm_wait_q;

  always_comb begin
    timing_refusal.armed = (addend_hit || latency_hit || dac_latency_hit) && timing_frozen;
    timing_refusal.loop_en = loop_en && (addend_hit || latency_hit || rw_hit[RwRefInterval]
        || (step_hit && !step_zero));
    timing_refusal.step_busy = (addend_hit || step_hit) && step_busy;
  end

  assign write_error = |(fixed_hit & ~FixedWritable)
      || |timing_refusal
      || (fixed_hit[RdCmd] && arm_refuse)
      || (fixed_hit[RdCoefData] && (apply_pending || coef_set_in_use))
      || (shadow_hit && apply_pending)
      || (fixed_hit[RdHDataQ] && (apply_pending || h_set_in_use))
      || (rw_hit[RwLaunchMode] && mode_refuse);

  // Register the setup decode for the access cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      rdata_q <= '0;
      counter_read_q <= '0;
      error_q <= 1'b0;
      write_ok_q <= 1'b0;
      arm_refuse_q <= 1'b0;
      refusal_q <= '0;
    end else if (capture) begin
      addr_q <= paddr_i;
      rdata_q <= pwrite_i ? '0 : read_data;
      counter_read_q <= pwrite_i ? '0 : counter_hit;
      error_q <= !read_hit || (pwrite_i && write_error);
      write_ok_q <= read_hit && !write_error;
      arm_refuse_q <= pwrite_i && fixed_hit[RdCmd] && arm_refuse;
      refusal_q <= pwrite_i ? timing_refusal : '0;
    end
  end

  // Record the last write that a timing rule refused
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_refusal_q <= '0;
    end else if (access && pwrite_i && |refusal_q) begin
      write_refusal_q <= {addr_q, RefusalAddrLsb'(refusal_q)};
    end
  end

  // Read a counter in the access cycle from its register, through a select registered in the
  // setup cycle. This is the count at the start of the access cycle, and it keeps the counters'
  // incrementers out of the address decode.
  always_comb begin
    count_data = '0;
    for (int unsigned i = 0; i < NumCounters; i++) begin
      count_data = count_data | (count[i] & {CountWidth{counter_read_q[i]}});
    end
  end

  assign pready_o  = ready_q;
  assign prdata_o  = rdata_q | count_data;
  assign pslverr_o = error_q;

  // Latch the wide time values on a read of their low word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_latch_q   <= '0;
      ref_ts_latch_q <= '0;
    end else if (capture && !pwrite_i) begin
      if (fixed_hit[RdTimeSecLo]) time_latch_q <= time_i;
      if (fixed_hit[RdRefTsSecLo]) ref_ts_latch_q <= servo_status_i.ref_ts;
    end
  end

  // Merge the strobed byte lanes
  always_comb begin
    for (int unsigned b = 0; b < ApbDataWidth / 8; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  assign write_bits = pwdata_i & byte_mask;
  assign cmd = write_en && addr_q == AddrCmd ? write_bits[4:0] : '0;

  // Write the plain registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumRw; i++) begin
        rw_q[i] <= RwTable[i].reset;
      end
    end else if (write_en) begin
      for (int unsigned i = 0; i < NumRw; i++) begin
        if (addr_q == RwTable[i].addr) begin
          rw_q[i] <= ((rw_q[i] & ~byte_mask) | write_bits) & RwTable[i].mask;
        end
      end
    end
  end

  assign shadow_write = write_en && ((addr_q >= AddrShadowFirst && addr_q <= AddrShadowLast)
      || (addr_q >= AddrChirpShadowFirst && addr_q <= AddrChirpShadowLast));
  assign mode_write = write_en && addr_q == AddrLaunchMode;
  assign enable_clear = write_en && addr_q == AddrCtrl && pstrb_i[0] && !pwdata_i[0]
      && rw_q[RwCtrl][0];
  assign cancel = enable_clear || cmd[CmdDisarm];

  // Write coefficients into the addressed set and step the address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_addr_q <= '0;
      coef_wr_q   <= '0;
    end else begin
      coef_wr_q.valid <= 1'b0;
      if (write_en && addr_q == AddrCoefAddr) begin
        coef_addr_q <= ((coef_addr_q & ~byte_mask[CoefAddrWidth-1:0])
            | write_bits[CoefAddrWidth-1:0]);
      end else if (write_en && addr_q == AddrCoefData) begin
        coef_wr_q.valid <= 1'b1;
        coef_wr_q.set <= coef_addr_q[CoefIndexWidth];
        coef_wr_q.phase <= coef_addr_q[CoefIndexWidth-1:5];
        coef_wr_q.tap <= coef_addr_q[4:0];
        coef_wr_q.data <= signed'(pwdata_i[CoefWidth-1:0]);
        coef_addr_q[CoefIndexWidth-1:0] <= coef_addr_q[CoefIndexWidth-1:0] + 1'b1;
      end
    end
  end

  // Write compressor coefficients and track the busy sets
  jd_ctrl_comp u_comp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(rw_q[RwCtrl][0]),
      .idle_i(idle_q),
      .active_set_i(active_comp_set),
      .launch_valid_i(launch_i.valid),
      .comp_busy_i(comp_busy_i),
      .addr_write_i(write_en && addr_q == AddrHAddr),
      .addr_bits_i(write_bits[HAddrWidth:0]),
      .addr_mask_i(byte_mask[HAddrWidth:0]),
      .data_write_i(write_en && addr_q == AddrHDataQ),
      .data_i_i(rw_q[RwHDataI][HCoefWidth-1:0]),
      .data_q_i(pwdata_i[HCoefWidth-1:0]),
      .h_addr_o(h_addr),
      .set_busy_o(comp_set_busy),
      .h_wr_o(h_wr_o)
  );

  // Take the launched pulse's set from the newest ring entry, which the launch always names
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launched_valid_q <= 1'b0;
      launched_set_q   <= 1'b0;
    end else if (launch_i.valid) begin
      launched_valid_q <= 1'b1;
      launched_set_q   <= active_mf_set;
    end
  end

  // Wait for the scheduler's answer to an arm. It ignores a second arm in that time, and the ring
  // entry it took must not be rewritten.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_wait_q <= 1'b0;
    end else if (cancel || sched_status_i.armed || sched_events_i.arm_refused) begin
      arm_wait_q <= 1'b0;
    end else if (sched_arm) begin
      arm_wait_q <= 1'b1;
    end
  end

  // Issue command pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= 1'b0;
      disarm_q <= 1'b0;
      tp_clear_q <= 1'b0;
      dac_write_q <= 1'b0;
    end else begin
      step_q <= cmd[CmdStep] || (step_q && step_busy_i);
      disarm_q <= cancel;
      tp_clear_q <= cmd[CmdTpClear];
      dac_write_q <= write_en && addr_q == AddrDacWord && rw_q[RwServoCtrl][1];
    end
  end

  // Assemble the shadow set
  always_comb begin
    shadow.period_ns = rw_q[RwPeriodNs][PeriodNsWidth-1:0];
    shadow.period_frac = rw_q[RwPeriodFrac];
    shadow.win_offset = rw_q[RwWinOffset][OffsetWidth-1:0];
    shadow.win_length = rw_q[RwWinLength][LenWidth-1:0];
    shadow.state_base = {rw_q[RwStateBaseHi][7:0], rw_q[RwStateBaseLo][31:12]};
    shadow.nco_inc = rw_q[RwNcoInc];
    shadow.mf_set = rw_q[RwDcCfg][0];
    shadow.mf_shift = rw_q[RwDcCfg][7:4];
    shadow.fade_thresh = rw_q[RwFadeThresh];
    shadow.gauge = rw_q[RwGauge][8:0];
    shadow.hp_k = rw_q[RwFilter][4:0];
    shadow.out_mode = out_mode_e'(rw_q[RwFilter][9:8]);
    shadow.avg_log2 = rw_q[RwFilter][14:12];
    shadow.out_shift = rw_q[RwFilter][20:16];
    shadow.trace_start = rw_q[RwTraceStart][LenWidth-1:0];
    shadow.trace_count = rw_q[RwTraceCount][LenWidth-1:0];
    shadow.trace_stride = rw_q[RwTraceStride][LenWidth-1:0];
    shadow.gate_bins = rw_q[RwGateBins][9:0];
    shadow.chirp_f0 = signed'(rw_q[RwChirpF0]);
    shadow.chirp_rate = signed'(rw_q[RwChirpRate]);
    shadow.chirp_bins = rw_q[RwChirpBins][ChirpBinsWidth-1:0];
    shadow.dac_amp = rw_q[RwDacAmp][DacAmpWidth-1:0];
    shadow.comp_bins = rw_q[RwCompBins][CompBinsWidth-1:0];
    shadow.comp_set = rw_q[RwCompSet][0];
    shadow.comp_shift = rw_q[RwCompShift][CompShiftWidth-1:0];
  end

  // Sequence APPLY, ARM and the ring
  jd_ctrl_ring u_ring (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .shadow_i(shadow),
      .round_trip_ns_i(rw_q[RwRoundTripNs][PeriodNsWidth-1:0]),
      .shadow_write_i(shadow_write),
      .launch_mode_i(launch_regs_o.launch_mode),
      .mode_write_i(mode_write),
      .apply_i(cmd[CmdApply]),
      .arm_i(cmd[CmdArm]),
      .arm_reject_i(access && pwrite_i && arm_refuse_q),
      .cancel_i(cancel),
      .launch_valid_i(launch_i.valid),
      .launch_idx_i(launch_i.ring_idx),
      .sched_arm_refused_i(sched_events_i.arm_refused),
      .ring_o(ring_o),
      .ring_cur_idx_o(ring_cur_idx_o),
      .sched_arm_o(sched_arm),
      .apply_pending_o(apply_pending),
      .arm_busy_o(arm_busy),
      .active_mf_set_o(active_mf_set),
      .active_comp_set_o(active_comp_set),
      .apply_status_o(apply_status),
      .applied_o(applied),
      .rejected_o(rejected),
      .arm_refused_o(arm_refused)
  );

  // Map events onto counters
  always_comb begin
    counter_event = '0;
    counter_event[CntLate] = stream_events_i.late;
    counter_event[CntSkipped] = stream_events_i.skipped;
    counter_event[CntStale] = stream_events_i.stale;
    counter_event[CntRerrBin] = stream_events_i.rerr_bin;
    counter_event[CntRerr] = stream_events_i.rerr;
    counter_event[CntDropped] = stream_events_i.dropped;
    counter_event[CntBerr] = stream_events_i.berr;
    counter_event[CntFade] = demod_events_i.fade;
    counter_event[CntOverrange] = chirp ? comp_events_i.ovr_bin : cap_events_i.ovr_bin;
    counter_event[CntHostLost] = packer_events_i.host_lost;
    counter_event[CntTraceSkipped] = packer_events_i.trace_skipped;
    counter_event[CntLaunchSkipped] = sched_events_i.launch_skipped;
    counter_event[CntLaunched] = sched_events_i.launched;
    counter_event[CntRefLoss] = servo_events_i.ref_loss;
    counter_event[CntGlitch] = servo_events_i.glitch;
    counter_event[CntDoubled] = servo_events_i.doubled;
    counter_event[CntMissing] = servo_events_i.missing;
    counter_event[CntOutside] = servo_events_i.outside;
    counter_event[CntLockGained] = servo_events_i.lock_gained;
    counter_event[CntLockLost] = servo_events_i.lock_lost;
    counter_event[CntRefReturn] = servo_events_i.ref_return;
    counter_event[CntWinOverlap] = cap_events_i.win_overlap;
    counter_event[CntCompSat] = comp_events_i.sat_bin;
  end

  // Clear a counter on any write to it
  always_comb begin
    for (int unsigned i = 0; i < NumCounters; i++) begin
      counter_clear[i] = write_en && addr_q == AddrCounterBase + reg_addr_t'(4 * i);
    end
  end

  jd_ctrl_counters #(
      .Count(NumCounters),
      .Width(CountWidth)
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(counter_event),
      .clear_i(counter_clear),
      .count_o(count)
  );

  // Map events onto interrupt sources
  assign idle_now = !rw_q[RwCtrl][0] && cap_idle_i && comp_idle_i && stream_idle_i && packer_idle_i;

  always_comb begin
    irq_event = '0;
    irq_event[IrqApplied] = applied;
    irq_event[IrqRejected] = rejected;
    irq_event[IrqArmRefused] = arm_refused || sched_events_i.arm_refused
        || (access && pwrite_i && arm_refuse_q);
    irq_event[IrqStepDisarm] = sched_events_i.step_disarm;
    irq_event[IrqLate] = stream_events_i.late;
    irq_event[IrqSkipped] = stream_events_i.skipped;
    irq_event[IrqStale] = stream_events_i.stale;
    irq_event[IrqDropped] = stream_events_i.dropped;
    irq_event[IrqRerr] = stream_events_i.rerr;
    irq_event[IrqBerr] = stream_events_i.berr;
    irq_event[IrqHostLost] = packer_events_i.host_lost;
    irq_event[IrqTraceSkipped] = packer_events_i.trace_skipped;
    irq_event[IrqLaunchSkipped] = sched_events_i.launch_skipped;
    irq_event[IrqFade] = demod_events_i.fade;
    irq_event[IrqOverrange] = chirp ? comp_events_i.ovr_bin : cap_events_i.ovr_bin;
    irq_event[IrqRefLoss] = servo_events_i.ref_loss;
    irq_event[IrqGlitch] = servo_events_i.glitch;
    irq_event[IrqDoubled] = servo_events_i.doubled;
    irq_event[IrqMissing] = servo_events_i.missing;
    irq_event[IrqOutside] = servo_events_i.outside;
    irq_event[IrqLockGained] = servo_events_i.lock_gained;
    irq_event[IrqLockLost] = servo_events_i.lock_lost;
    irq_event[IrqTpErr] = cap_events_i.tp_err;
    irq_event[IrqIdle] = idle_d && !idle_q && drain_q;
    irq_event[IrqTsNew] = servo_events_i.ts_new;
    irq_event[IrqRefReturn] = servo_events_i.ref_return;
    irq_event[IrqWinOverlap] = cap_events_i.win_overlap;
    irq_event[IrqCompSat] = comp_events_i.sat_bin;
  end

  // Clear on a written 1, but let a new event win
  assign irq_clear = write_en && addr_q == AddrIrqStatus ? write_bits[NumIrqs-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = write_en && addr_q == AddrIrqEnable
      ? write_bits[NumIrqs-1:0] | (rw_q[RwIrqEnable][NumIrqs-1:0] & ~byte_mask[NumIrqs-1:0])
      : rw_q[RwIrqEnable][NumIrqs-1:0];

  // Restart the idle count while bins of a launched pulse can still be in flight. Outside a
  // drain nothing has been launched, so a unit that is briefly busy after reset does not restart it.
  assign idle_restart = !idle_now && (rw_q[RwCtrl][0] || drain_q);

  always_comb begin
    idle_count_d = idle_count_q;
    if (idle_restart) begin
      idle_count_d = '0;
    end else if (idle_now && idle_count_q != IdleCountWidth'(IdleHoldCycles)) begin
      idle_count_d = idle_count_q + 1'b1;
    end
  end

  // Hold IDLE at 1 outside a drain. The units leave reset busy for a few cycles, and nothing can
  // be in flight before ENABLE has been set.
  assign idle_d = !rw_q[RwCtrl][0]
      && (!drain_q || (idle_now && idle_count_d == IdleCountWidth'(IdleHoldCycles)));

  // Start from a full count, because reset empties the sample path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= IdleCountWidth'(IdleHoldCycles);
    end else begin
      idle_count_q <= idle_count_d;
    end
  end

  // Report IDLE only at the end of a drain, not when the units leave reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else if (rw_q[RwCtrl][0]) begin
      drain_q <= 1'b1;
    end else if (idle_d) begin
      drain_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
      idle_q <= 1'b1;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= |(irq_status_d & irq_enable_d);
      idle_q <= idle_d;
    end
  end

  // Drive the unit registers
  assign enable_o = rw_q[RwCtrl][0];

  always_comb begin
    cap_regs_o.x_offset = signed'(rw_q[RwTrimXOffset][15:0]);
    cap_regs_o.x_gain = rw_q[RwTrimXGain][15:0];
    cap_regs_o.y_offset = signed'(rw_q[RwTrimYOffset][15:0]);
    cap_regs_o.y_gain = rw_q[RwTrimYGain][15:0];
    cap_regs_o.tp_enable = rw_q[RwTpCtrl][0];
    cap_regs_o.tp_prbs = rw_q[RwTpCtrl][1];
    cap_regs_o.tp_clear = tp_clear_q;
  end

  assign coef_wr_o = coef_wr_q;

  always_comb begin
    launch_regs_o.launch_mode = launch_mode_e'(rw_q[RwLaunchMode][0]);
    launch_regs_o.dac_latency = rw_q[RwDacLatency][DacLatencyWidth-1:0];
  end

  assign chirp = launch_regs_o.launch_mode == LAUNCH_CHIRP;

  always_comb begin
    tb_regs_o.addend.ns = rw_q[RwAddendNs][AddendNsWidth-1:0];
    tb_regs_o.addend.frac = rw_q[RwAddendFrac];
    tb_regs_o.ref_interval = rw_q[RwRefInterval][NsWidth-1:0];
    tb_regs_o.pps_width = rw_q[RwPpsWidth][15:0];
    tb_regs_o.ser_latency = rw_q[RwSerLatency][ExtLatencyWidth-1:0];
    tb_regs_o.des_latency = rw_q[RwDesLatency][ExtLatencyWidth-1:0];
  end

  always_comb begin
    sw_step_o.valid = step_q;
    sw_step_o.sec = signed'({rw_q[RwStepSecHi][15:0], rw_q[RwStepSecLo]});
    sw_step_o.ns = signed'(rw_q[RwStepNs][NsWidth:0]);
    sw_step_o.frac = rw_q[RwStepFrac];
  end

  always_comb begin
    sched_cmd_o.arm = sched_arm;
    sched_cmd_o.disarm = disarm_q;
    sched_cmd_o.t0_sec = {rw_q[RwT0SecHi][15:0], rw_q[RwT0SecLo]};
    sched_cmd_o.t0_ns = rw_q[RwT0Ns][NsWidth-1:0];
  end

  always_comb begin
    servo_regs_o.loop_en = rw_q[RwServoCtrl][0];
    servo_regs_o.dac_manual = rw_q[RwServoCtrl][1];
    servo_regs_o.dac_write = dac_write_q;
    servo_regs_o.dac_word = rw_q[RwDacWord][DacWidth-1:0];
    servo_regs_o.dac_div = rw_q[RwDacDiv][7:0];
    servo_regs_o.glitch_min = rw_q[RwGlitchMin][7:0];
    servo_regs_o.accept_win = rw_q[RwAcceptWin][15:0];
    servo_regs_o.kp = rw_q[RwServoKp][15:0];
    servo_regs_o.ki = rw_q[RwServoKi][15:0];
    servo_regs_o.lock_thresh = rw_q[RwLockThresh][15:0];
    servo_regs_o.lock_count = rw_q[RwLockCount][7:0];
    servo_regs_o.loss_count = rw_q[RwLossCount][7:0];
    servo_regs_o.kp_shift = rw_q[RwServoShift][4:0];
    servo_regs_o.ki_shift = rw_q[RwServoShift][12:8];
    servo_regs_o.avg_log2 = rw_q[RwServoShift][19:16];
    servo_regs_o.freq_gain = rw_q[RwServoFreq][15:0];
    servo_regs_o.freq_shift = rw_q[RwServoFreq][20:16];
  end

  assign irq_o = irq_q;

  // Check the APB slave
  logic timing_write;
  logic addend_write;
  logic loop_step;

  assign addend_write = write_en && (addr_q == AddrAddendNs || addr_q == AddrAddendFrac);
  assign timing_write = addend_write || (write_en && (addr_q == AddrSerLatency
      || addr_q == AddrDesLatency || addr_q == AddrDacLatency));
  assign loop_step = cmd[CmdStep] && loop_en;

  `JD_CTRL_ASSERT(a_ready_held, pready_o |=> pready_o)
  // Check the address only in the completing access cycle, because the decode is repeated while
  // pready_o is low and addr_q still holds its reset value in the first cycle after reset.
  `JD_CTRL_ASSERT(a_addr_stable, access |-> paddr_i == addr_q)
  `JD_CTRL_ASSERT(a_access_follows_setup, psel_i && !penable_i |=> psel_i && penable_i)
  `JD_CTRL_ASSERT(a_step_held_until_taken, step_q && !step_busy_i |=> !step_q)
  `JD_CTRL_ASSERT(a_arm_only_enabled, sched_cmd_o.arm |-> enable_o)
  `JD_CTRL_ASSERT(a_irq_level, irq_o == |(irq_status_q & rw_q[RwIrqEnable][NumIrqs-1:0]))
  `JD_CTRL_ASSERT(a_shadow_frozen, apply_pending |-> !shadow_write)
  `JD_CTRL_ASSERT(a_timing_frozen, timing_write |-> !sched_status_i.armed)
  `JD_CTRL_ASSERT(a_loop_rates_held, (timing_write && addr_q != AddrDacLatency)
                                     || (write_en && addr_q == AddrRefInterval) |-> !loop_en)
  `JD_CTRL_ASSERT(a_mode_static, mode_write |-> !$past(enable_o) && $past(idle_q))
  `JD_CTRL_ASSERT(a_loop_whole_seconds, loop_step |-> step_zero)
  `JD_CTRL_ASSERT(a_step_addend_held, addend_write |-> !$past(step_busy))
  `JD_CTRL_ASSERT(a_refusal_refused, access && pwrite_i && |refusal_q |-> pslverr_o)
  `JD_CTRL_ASSERT(a_arm_answered, arm_wait_q |-> ##[0:ArmAnswerCycles] !arm_wait_q)
  `JD_CTRL_ASSERT(a_idle_held, !idle_q ##1 idle_q |-> idle_count_q == IdleCountWidth'(IdleHoldCycles))
  `JD_CTRL_ASSERT(a_idle_disabled, idle_q |-> !$past(enable_o))
  `JD_CTRL_ASSERT(a_idle_outside_drain, !enable_o && !drain_q |=> idle_q)

  `undef JD_CTRL_ASSERT

endmodule
