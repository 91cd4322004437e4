// ADC capture

module jd_adc_capture (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic [jd_pkg::AdcLanes-1:0][jd_pkg::AdcWidth-1:0] adc_x_i,
    input  logic [jd_pkg::AdcLanes-1:0][jd_pkg::AdcWidth-1:0] adc_y_i,
    input  jd_pkg::cap_regs_t                             cap_regs_i,
    input  jd_pkg::ring_t                                 ring_i,
    input  jd_pkg::launch_t                               launch_i,
    output jd_pkg::adc_beat_t                             adc_o,
    output jd_pkg::cap_desc_t                             cap_desc_o,
    output jd_pkg::cap_status_t                           cap_status_o,
    output jd_pkg::cap_events_t                           cap_events_o,
    output logic                                          idle_o
);

  // Placeholder body until the unit lands
  assign adc_o = '0;
  assign cap_desc_o = '0;
  assign cap_status_o = '0;
  assign cap_events_o = '0;
  assign idle_o = 1'b1;

endmodule
