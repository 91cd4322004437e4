// PPS servo

module jd_pps_servo (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [jd_pkg::SerBins-1:0]    pps_ref_des_i,
    input  jd_pkg::tai_t                  time_i,
    input  logic [jd_pkg::NsWidth-1:0]    ref_phase_ns_i,
    input  logic [jd_pkg::FracWidth-1:0]  ref_phase_frac_i,
    input  jd_pkg::tb_regs_t              tb_regs_i,
    input  jd_pkg::servo_regs_t           servo_regs_i,
    output jd_pkg::step_t                 servo_step_o,
    output jd_pkg::servo_status_t         servo_status_o,
    output jd_pkg::servo_events_t         servo_events_o,
    output logic                          dac_sclk_o,
    output logic                          dac_sync_no,
    output logic                          dac_sdin_o
);

  // Placeholder body until the unit lands
  assign servo_step_o = '0;
  assign servo_status_o = '0;
  assign servo_events_o = '0;
  assign dac_sclk_o = '0;
  assign dac_sdin_o = '0;
  assign dac_sync_no = 1'b1;

endmodule
