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
  tai_t stamp;
  logic stamp_new;
  logic stamp_valid;
  logic glitch;
  logic dac_busy;
  logic unused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addend_q <= '0;
    end else begin
      addend_q <= tb_regs_i.addend;
    end
  end

  jd_servo_edge u_edge (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .word_i(pps_ref_des_i),
      .time_i(time_i),
      .addend_i(addend_q),
      .des_latency_i(tb_regs_i.des_latency),
      .glitch_min_i(servo_regs_i.glitch_min),
      .stamp_o(stamp),
      .stamp_new_o(stamp_new),
      .stamp_valid_o(stamp_valid),
      .glitch_o(glitch)
  );

  jd_servo_dac u_dac (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(servo_regs_i.dac_write),
      .word_i(servo_regs_i.dac_word),
      .divider_i(servo_regs_i.dac_div),
      .sclk_o(dac_sclk_o),
      .sync_no(dac_sync_no),
      .sdin_o(dac_sdin_o),
      .busy_o(dac_busy)
  );

  // Report the front end, with the loop fields held at zero
  always_comb begin
    servo_status_o = '0;
    servo_status_o.ref_ts = stamp;
    servo_status_o.ts_valid = stamp_valid;
    servo_status_o.dac_busy = dac_busy;
    servo_events_o = '0;
    servo_events_o.ts_new = stamp_new;
    servo_events_o.glitch = glitch;
  end

  assign servo_step_o = '0;

  assign unused = ^{ref_phase_ns_i, ref_phase_frac_i, tb_regs_i.ref_interval, tb_regs_i.pps_width,
                    tb_regs_i.ser_latency, servo_regs_i.loop_en, servo_regs_i.dac_manual,
                    servo_regs_i.accept_win, servo_regs_i.kp, servo_regs_i.ki,
                    servo_regs_i.lock_thresh, servo_regs_i.lock_count, servo_regs_i.loss_count,
                    servo_regs_i.kp_shift, servo_regs_i.ki_shift, servo_regs_i.avg_log2,
                    servo_regs_i.freq_gain, servo_regs_i.freq_shift};

  // Invariants
  `JD_SERVO_ASSERT(a_no_step, !servo_step_o.valid)
  `JD_SERVO_ASSERT(a_valid_after_new, servo_events_o.ts_new |-> servo_status_o.ts_valid)

  `undef JD_SERVO_ASSERT

endmodule
