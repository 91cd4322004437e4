// Time base

module jd_time_base (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  jd_pkg::tb_regs_t                     tb_regs_i,
    input  jd_pkg::step_t                        sw_step_i,
    input  jd_pkg::step_t                        servo_step_i,
    output jd_pkg::tai_t                         time_o,
    output jd_pkg::step_t                        step_o,
    output logic [jd_pkg::NsWidth-1:0]           ref_phase_ns_o,
    output logic [jd_pkg::FracWidth-1:0]         ref_phase_frac_o,
    output logic                                 step_busy_o,
    output logic [jd_pkg::SerBins-1:0]           pps_out_ser_o
);

  // Placeholder body until the unit lands
  assign time_o = '0;
  assign step_o = '0;
  assign ref_phase_ns_o = '0;
  assign ref_phase_frac_o = '0;
  assign pps_out_ser_o = '0;
  assign step_busy_o = 1'b1;

endmodule
