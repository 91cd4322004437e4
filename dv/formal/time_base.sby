[tasks]
time_base
time_base_prove
time_base_exact
reach_step_back
reach_rollover
reach_addend
time_base_place
time_base_place_bmc
reach_place
time_base_interval_hit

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
time_base_place: mode prove
time_base_place: depth 8
time_base_place_bmc: mode bmc
time_base_place_bmc: depth 79
time_base_place_bmc: vcd off
reach_place: mode bmc
reach_place: depth 80
reach_place: expect fail
reach_place: vcd off
time_base_interval_hit: mode bmc
time_base_interval_hit: depth 74
multiclock off

[engines]
time_base: abc bmc3
time_base_prove: smtbmc yices
time_base_exact: smtbmc yices
reach_step_back: abc bmc3
reach_rollover: abc bmc3
reach_addend: abc bmc3
time_base_place: smtbmc bitwuzla
time_base_place_bmc: abc bmc3
reach_place: abc bmc3
time_base_interval_hit: abc bmc3

[script]
time_base: read_slang -D FRAC_SET --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
time_base_prove: read_slang -D INDUCTION -D FRAC_SET --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
time_base_exact: read_slang -D INDUCTION -D EXACT -D FRAC_SET --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_step_back: read_slang -D REACH -D FRAC_SET -D REACH_STEP_BACK --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_rollover: read_slang -D REACH -D FRAC_SET -D REACH_ROLLOVER --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_addend: read_slang -D REACH -D FRAC_SET -D REACH_ADDEND --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
time_base_place: read_slang -D INDUCTION -D PLACE -D FRAC_SET --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
time_base_place_bmc: read_slang -D PLACE -D PLACE_HIT -D FRAC_SET --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
reach_place: read_slang -D REACH -D FRAC_SET -D REACH_PLACE --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
time_base_interval_hit: read_slang -D PLACE -D PLACE_INTERVAL_HIT -D FRAC_SET --top jd_time_base_formal jd_pkg.sv jd_tb_pkg.sv jd_tb_scale.sv jd_tb_step.sv jd_tb_window.sv jd_tb_countdown.sv jd_tb_pulse_word.sv jd_time_base.sv jd_time_base_formal.sv
prep -top jd_time_base_formal

[files]
../../rtl/jd_pkg.sv
../../rtl/jd_tb_pkg.sv
../../rtl/jd_tb_scale.sv
../../rtl/jd_tb_step.sv
../../rtl/jd_tb_window.sv
../../rtl/jd_tb_countdown.sv
../../rtl/jd_tb_pulse_word.sv
../../rtl/jd_time_base.sv
jd_time_base_formal.sv
