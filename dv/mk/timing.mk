# Timing and control tests at the top level

BUILDS += timing
timing_TOP := tb_timing

$(call test_run,launch_grid,timing,+test=launch_grid +seed=1)
$(call test_run,period_change,timing,+test=period_change +seed=2)
$(call test_run,launch_steps,timing,+test=launch_steps +seed=3)
$(call test_run,launch_fullwindow,timing,+test=launch_fullwindow +seed=4)
$(call test_run,arm_newset,timing,+test=arm_newset +seed=5)
$(call test_run,apply_checks,timing,+test=apply_checks +seed=6)
$(call test_run,pps_time,timing,+test=pps_time +seed=7)
$(call test_run,ref_dac,timing,+test=ref_dac +seed=8)
$(call test_run,converter,timing,+test=converter +seed=9)
$(call test_run,launch_subbin_step,timing,+test=launch_subbin_step +seed=10)
$(call test_run,step_busy_hold,timing,+test=step_busy_hold +seed=11)
$(call test_run,ref_step_edge,timing,+test=ref_step_edge +seed=12)
$(call test_run,step_catchup,timing,+test=step_catchup +seed=13)
$(call test_run,armed_latency,timing,+test=armed_latency +seed=14)
$(call test_run,launch_residual,timing,+test=launch_residual +seed=15)
$(call test_run,loop_whole_step,timing,+test=loop_whole_step +seed=16)
$(call test_run,loop_write_rules,timing,+test=loop_write_rules +seed=17)
$(call test_run,loop_ref_loss_twice,timing,+test=loop_ref_loss_twice +seed=18)
$(call test_run,win_overlap_step,timing,+test=win_overlap_step +seed=19)
$(call test_run,addend_step_race,timing,+test=addend_step_race +seed=20)
# Launch lead: gen_launch_o and step_notice_o ahead of launch_o and step_o, gen_cancel_o on a disarm,
# the disarm one and two cycles before launch_o, and the chirp-mode gate and window
$(call test_run,launch_lead,timing,+test=launch_lead +seed=21)
$(call test_run,launch_cancel_edge,timing,+test=launch_cancel_edge +seed=22)
$(call test_run,chirp_gate,timing,+test=chirp_gate +seed=23)
# A step whose notice comes before ARM and whose step_o comes after it, taken and refused
$(call test_run,arm_held_step,timing,+test=arm_held_step +seed=24)
# Chirp mode: a re-ARM places a window in the last slot of the hop after the previous window, where it
# is refused, and in the first slot after the hop, where it is accepted. Gate mode accepts the first spacing.
$(call test_run,chirp_guard,timing,+test=chirp_guard +seed=25)
# ADDEND writes while the time passes a boundary and while a PPS edge is due, then many writes at random
# phases of the interval, each checked cycle by cycle against the counting and PPS placement rules
$(call test_run,addend_write_phase,timing,+test=addend_write_phase +seed=26)
$(call test_run,addend_write_edge,timing,+test=addend_write_edge +seed=27)
$(call test_run,addend_write_toggle,timing,+test=addend_write_toggle +seed=28)
# REF_INTERVAL writes whose new interval has an edge next to cycle J, each checked cycle by cycle against the
# reference phase and PPS placement rules, and the first resynchronization after reset
$(call test_run,ref_interval_write,timing,+test=ref_interval_write +seed=29)
$(call test_run,ref_interval_toggle,timing,+test=ref_interval_toggle +seed=30)
$(call test_run,ref_interval_reset,timing,+test=ref_interval_reset +seed=31)
