// PPS servo

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pps_servo (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                  [  jd_pkg::SerBins-1:0] pps_ref_des_i,
    input  jd_pkg::tai_t                                  time_i,
    input  logic                  [  jd_pkg::NsWidth-1:0] ref_phase_ns_i,
    input  logic                  [jd_pkg::FracWidth-1:0] ref_phase_frac_i,
    input  jd_pkg::tb_regs_t                              tb_regs_i,
    input  jd_pkg::servo_regs_t                           servo_regs_i,
    output jd_pkg::step_t                                 servo_step_o,
    output jd_pkg::servo_status_t                         servo_status_o,
    output jd_pkg::servo_events_t                         servo_events_o,
    output logic                                          dac_sclk_o,
    output logic                                          dac_sync_no,
    output logic                                          dac_sdin_o
);

`ifndef SYNTHESIS
  `define JD_SERVO_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_SERVO_ASSERT(name, prop)
`endif

  import jd_pkg::*;

  addend_t addend_q;
  logic [NsWidth-1:0] interval_q;
  logic [NsWidth-1:0] half_q;
  logic above_q;
  logic [2:0] end_q;
  logic active;

  tai_t stamp;
  logic [NsWidth-1:0] stamp_phase_ns;
  logic [FracWidth-1:0] stamp_phase_frac;
  logic stamp_new;
  logic stamp_valid;
  logic glitch;

  servo_err_t err;
  logic locked;
  logic holdover;
  logic ref_lost;
  logic signed [31:0] phase_err;
  step_t step;
  servo_events_t loop_events;
  servo_op_e op;
  logic signed [ServoErrWidth-1:0] op_first;
  logic signed [31:0] op_e32;

  logic dac_write;
  logic [DacWidth-1:0] dac_word;
  logic [DacWidth-1:0] dac_avg;
  logic dac_busy;
  logic unused;

  // Register the settings that the front end and the error use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addend_q <= '0;
      interval_q <= '0;
      half_q <= '0;
    end else begin
      addend_q <= tb_regs_i.addend;
      interval_q <= tb_regs_i.ref_interval;
      half_q <= tb_regs_i.ref_interval >> 1;
    end
  end

  // Find the interval ends, half an interval after each boundary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= 1'b0;
      end_q   <= '0;
    end else begin
      above_q <= ref_phase_ns_i >= half_q;
      end_q   <= {end_q[1:0], (ref_phase_ns_i >= half_q) && !above_q};
    end
  end

  assign active = servo_regs_i.loop_en && !servo_regs_i.dac_manual;

  jd_servo_edge u_edge (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .word_i(pps_ref_des_i),
      .time_i(time_i),
      .ref_phase_ns_i(ref_phase_ns_i),
      .ref_phase_frac_i(ref_phase_frac_i),
      .interval_i(interval_q),
      .addend_i(addend_q),
      .des_latency_i(tb_regs_i.des_latency),
      .glitch_min_i(servo_regs_i.glitch_min),
      .stamp_o(stamp),
      .phase_ns_o(stamp_phase_ns),
      .phase_frac_o(stamp_phase_frac),
      .stamp_new_o(stamp_new),
      .stamp_valid_o(stamp_valid),
      .glitch_o(glitch)
  );

  jd_servo_error u_error (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .stamp_new_i(stamp_new),
      .phase_ns_i(stamp_phase_ns),
      .phase_frac_i(stamp_phase_frac),
      .interval_i(interval_q),
      .half_i(half_q),
      .lock_thresh_i(servo_regs_i.lock_thresh),
      .accept_win_i(servo_regs_i.accept_win),
      .err_o(err)
  );

  jd_servo_fsm u_fsm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .active_i(active),
      .err_i(err),
      .end_i(end_q[2]),
      .lock_count_i(servo_regs_i.lock_count),
      .loss_count_i(servo_regs_i.loss_count),
      .locked_o(locked),
      .holdover_o(holdover),
      .ref_lost_o(ref_lost),
      .phase_err_o(phase_err),
      .step_o(step),
      .events_o(loop_events),
      .op_o(op),
      .first_o(op_first),
      .e32_o(op_e32)
  );

  jd_servo_word u_word (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .active_i(active),
      .edge_valid_i(err.valid),
      .edge_e16_i(err.e16),
      .edge_e32_i(err.e32),
      .op_i(op),
      .first_i(op_first),
      .e32_i(op_e32),
      .interval_i(interval_q),
      .kp_i(servo_regs_i.kp),
      .kp_shift_i(servo_regs_i.kp_shift),
      .ki_i(servo_regs_i.ki),
      .ki_shift_i(servo_regs_i.ki_shift),
      .freq_gain_i(servo_regs_i.freq_gain),
      .freq_shift_i(servo_regs_i.freq_shift),
      .avg_log2_i(servo_regs_i.avg_log2),
      .manual_write_i(servo_regs_i.dac_write),
      .manual_word_i(servo_regs_i.dac_word),
      .dac_busy_i(dac_busy),
      .dac_write_o(dac_write),
      .dac_word_o(dac_word),
      .dac_avg_o(dac_avg)
  );

  jd_servo_dac u_dac (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(dac_write),
      .word_i(dac_word),
      .divider_i(servo_regs_i.dac_div),
      .sclk_o(dac_sclk_o),
      .sync_no(dac_sync_no),
      .sdin_o(dac_sdin_o),
      .busy_o(dac_busy)
  );

  // Report the loop and the front end
  always_comb begin
    servo_status_o = '0;
    servo_status_o.locked = locked;
    servo_status_o.holdover = holdover;
    servo_status_o.ref_lost = ref_lost;
    servo_status_o.ref_ts = stamp;
    servo_status_o.ts_valid = stamp_valid;
    servo_status_o.phase_err = phase_err;
    servo_status_o.dac_avg = dac_avg;
    servo_status_o.dac_busy = dac_busy;
    servo_events_o = loop_events;
    servo_events_o.ts_new = stamp_new;
    servo_events_o.glitch = glitch;
  end

  assign servo_step_o = step;

  assign unused = ^{tb_regs_i.pps_width, tb_regs_i.ser_latency};

  // Invariants
  `JD_SERVO_ASSERT(a_valid_after_new, servo_events_o.ts_new |-> servo_status_o.ts_valid)
  `JD_SERVO_ASSERT(a_step_within_second, servo_step_o.valid |-> servo_step_o.sec == '0)
  `JD_SERVO_ASSERT(a_step_only_active, servo_step_o.valid |-> $past(active))
  `JD_SERVO_ASSERT(
      a_flags_off,
      $past(!active)
      |-> !servo_status_o.locked && !servo_status_o.holdover && !servo_status_o.ref_lost)

  `undef JD_SERVO_ASSERT

endmodule
