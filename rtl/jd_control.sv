// Control and status registers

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

  // Placeholder body until the unit lands
  assign pready_o = 1'b1;
  assign prdata_o = '0;
  assign pslverr_o = 1'b0;
  assign ring_o = '0;
  assign ring_cur_idx_o = '0;
  assign enable_o = 1'b0;
  assign cap_regs_o = '0;
  assign coef_wr_o = '0;
  assign tb_regs_o = '0;
  assign sw_step_o = '0;
  assign sched_cmd_o = '0;
  assign servo_regs_o = '0;
  assign irq_o = 1'b0;

endmodule
