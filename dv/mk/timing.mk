# Timing and control tests at the top level

BUILDS += timing
timing_TOP := tb_timing

RUNS += launch_grid
launch_grid_BUILD := timing
launch_grid_ARGS := +test=launch_grid +seed=1

RUNS += period_change
period_change_BUILD := timing
period_change_ARGS := +test=period_change +seed=2

RUNS += launch_steps
launch_steps_BUILD := timing
launch_steps_ARGS := +test=launch_steps +seed=3

RUNS += launch_fullwindow
launch_fullwindow_BUILD := timing
launch_fullwindow_ARGS := +test=launch_fullwindow +seed=4

RUNS += arm_newset
arm_newset_BUILD := timing
arm_newset_ARGS := +test=arm_newset +seed=5

RUNS += apply_checks
apply_checks_BUILD := timing
apply_checks_ARGS := +test=apply_checks +seed=6

RUNS += pps_time
pps_time_BUILD := timing
pps_time_ARGS := +test=pps_time +seed=7

RUNS += ref_dac
ref_dac_BUILD := timing
ref_dac_ARGS := +test=ref_dac +seed=8

RUNS += converter
converter_BUILD := timing
converter_ARGS := +test=converter +seed=9

RUNS += launch_subbin_step
launch_subbin_step_BUILD := timing
launch_subbin_step_ARGS := +test=launch_subbin_step +seed=10

RUNS += step_busy_hold
step_busy_hold_BUILD := timing
step_busy_hold_ARGS := +test=step_busy_hold +seed=11

RUNS += ref_step_edge
ref_step_edge_BUILD := timing
ref_step_edge_ARGS := +test=ref_step_edge +seed=12

RUNS += step_catchup
step_catchup_BUILD := timing
step_catchup_ARGS := +test=step_catchup +seed=13

RUNS += armed_latency
armed_latency_BUILD := timing
armed_latency_ARGS := +test=armed_latency +seed=14

RUNS += launch_residual
launch_residual_BUILD := timing
launch_residual_ARGS := +test=launch_residual +seed=15

RUNS += loop_whole_step
loop_whole_step_BUILD := timing
loop_whole_step_ARGS := +test=loop_whole_step +seed=16

RUNS += loop_write_rules
loop_write_rules_BUILD := timing
loop_write_rules_ARGS := +test=loop_write_rules +seed=17

RUNS += loop_ref_loss_twice
loop_ref_loss_twice_BUILD := timing
loop_ref_loss_twice_ARGS := +test=loop_ref_loss_twice +seed=18

RUNS += win_overlap_step
win_overlap_step_BUILD := timing
win_overlap_step_ARGS := +test=win_overlap_step +seed=19

RUNS += addend_step_race
addend_step_race_BUILD := timing
addend_step_race_ARGS := +test=addend_step_race +seed=20
