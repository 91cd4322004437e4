[tasks]
time_base
time_base_late
time_base_prove
reach_step_back
reach_rollover
reach_late_step

[options]
time_base: mode bmc
time_base: depth 72
time_base_late: mode bmc
time_base_late: depth 140
time_base_prove: mode prove
reach_step_back: mode bmc
reach_step_back: depth 72
reach_step_back: expect fail
reach_step_back: vcd off
reach_rollover: mode bmc
reach_rollover: depth 72
reach_rollover: expect fail
reach_rollover: vcd off
reach_late_step: mode bmc
reach_late_step: depth 140
reach_late_step: expect fail
reach_late_step: vcd off
multiclock off

[engines]
time_base: abc bmc3
time_base_late: abc bmc3
time_base_prove: abc pdr
reach_step_back: abc bmc3
reach_rollover: abc bmc3
reach_late_step: abc bmc3

[script]
time_base: read_slang --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
time_base_late: read_slang -D LATE --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
time_base_prove: read_slang --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_step_back: read_slang -D REACH_STEP_BACK --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_late_step: read_slang -D LATE -D REACH_STEP_BACK --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_rollover: read_slang -D REACH_ROLLOVER --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
prep -top jd_time_base_formal

[files]
../../rtl/jd_pkg.sv
../../rtl/jd_tb_pkg.sv
../../rtl/jd_tb_scale.sv
../../rtl/jd_tb_step.sv
../../rtl/jd_tb_multiples.sv
../../rtl/jd_tb_countdown.sv
../../rtl/jd_tb_pulse_word.sv
../../rtl/jd_time_base.sv
jd_time_base_formal.sv
