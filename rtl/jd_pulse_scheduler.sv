// Pulse scheduler

module jd_pulse_scheduler (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  jd_pkg::tai_t                time_i,
    input  jd_pkg::step_t               step_i,
    input  jd_pkg::tb_regs_t            tb_regs_i,
    input  jd_pkg::sched_cmd_t          sched_cmd_i,
    input  jd_pkg::ring_t               ring_i,
    input  jd_pkg::ring_idx_t           ring_cur_idx_i,
    input  jd_pkg::servo_status_t       servo_status_i,
    output logic [jd_pkg::SerBins-1:0]  launch_ser_o,
    output jd_pkg::launch_t             launch_o,
    output jd_pkg::launch_desc_t        launch_desc_o,
    output jd_pkg::sched_status_t       sched_status_o,
    output jd_pkg::sched_events_t       sched_events_o
);

  // Placeholder body until the unit lands
  assign launch_ser_o = '0;
  assign launch_o = '0;
  assign launch_desc_o = '0;
  assign sched_status_o = '0;
  assign sched_events_o = '0;

endmodule
