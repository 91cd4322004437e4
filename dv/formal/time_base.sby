[tasks]
time_base
time_base_prove
time_base_exact
reach_step_back
reach_rollover
reach_addend

[options]
time_base: mode bmc
time_base: depth 75
time_base: vcd off
time_base_prove: mode prove
time_base_prove: depth 10
time_base_exact: mode prove
time_base_exact: depth 10
reach_step_back: mode bmc
reach_step_back: depth 75
reach_step_back: expect fail
reach_step_back: vcd off
reach_rollover: mode bmc
reach_rollover: depth 75
reach_rollover: expect fail
reach_rollover: vcd off
reach_addend: mode bmc
reach_addend: depth 80
reach_addend: expect fail
reach_addend: vcd off
multiclock off

[engines]
time_base: abc bmc3
time_base_prove: smtbmc yices
time_base_exact: smtbmc yices
reach_step_back: abc bmc3
reach_rollover: abc bmc3
reach_addend: abc bmc3

[script]
time_base: read_slang -D FRAC_SET --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
time_base_prove: read_slang -D INDUCTION -D FRAC_SET --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
time_base_exact: read_slang -D INDUCTION -D EXACT -D FRAC_SET --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_step_back: read_slang -D REACH -D FRAC_SET -D REACH_STEP_BACK --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_rollover: read_slang -D REACH -D FRAC_SET -D REACH_ROLLOVER --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_addend: read_slang -D REACH -D FRAC_SET -D REACH_ADDEND --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_multiples.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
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
