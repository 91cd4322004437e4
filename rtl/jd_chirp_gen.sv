// Chirp generator

module jd_chirp_gen (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  jd_pkg::launch_regs_t                                            launch_regs_i,
    input  jd_pkg::tb_regs_t                                                tb_regs_i,
    input  jd_pkg::ring_t                                                   ring_i,
    input  jd_pkg::launch_t                                                 gen_launch_i,
    input  logic                                                            gen_cancel_i,
    input  logic                [jd_pkg::AdcLanes-1:0][jd_pkg::PhaseWidth-1:0] nco_phase_i,
    output logic                [jd_pkg::AdcLanes-1:0][jd_pkg::AomDacWidth-1:0] aom_dac_o
);

  assign aom_dac_o = '0;

endmodule
