# Top-level testbench runs

BUILDS += top
top_TOP := tb_top

RUNS += top_smoke
top_smoke_BUILD := top
top_smoke_ARGS := +seed=1 +test=smoke +max_cycles=20000

RUNS += top_e2e
top_e2e_BUILD := top
top_e2e_ARGS := +seed=2 +test=e2e +max_cycles=400000

RUNS += top_phase
top_phase_BUILD := top
top_phase_ARGS := +seed=3 +test=phase +max_cycles=400000
top_phase_POST := python3 dv/scripts/check_phase.py $$dir/$$name

RUNS += top_throughput
top_throughput_BUILD := top
top_throughput_ARGS := +seed=4 +test=throughput +max_cycles=1600000

RUNS += top_throughput_ideal
top_throughput_ideal_BUILD := top
top_throughput_ideal_ARGS := +seed=5 +test=throughput_ideal +max_cycles=200000

RUNS += top_dr1
top_dr1_BUILD := top
top_dr1_ARGS := +seed=6 +test=dr1 +max_cycles=300000

RUNS += top_gauge
top_gauge_BUILD := top
top_gauge_ARGS := +seed=7 +test=gauge +max_cycles=400000

RUNS += top_hostbp
top_hostbp_BUILD := top
top_hostbp_ARGS := +seed=8 +test=hostbp +max_cycles=400000

RUNS += top_corners
top_corners_BUILD := top
top_corners_ARGS := +seed=9 +test=corners +max_cycles=300000

RUNS += top_dr2_l8
top_dr2_l8_BUILD := top
top_dr2_l8_ARGS := +seed=10 +test=dr2 +gauge=8 +max_cycles=300000

RUNS += top_dr2_l64
top_dr2_l64_BUILD := top
top_dr2_l64_ARGS := +seed=12 +test=dr2 +gauge=64 +max_cycles=300000

RUNS += top_dr6
top_dr6_BUILD := top
top_dr6_ARGS := +seed=11 +test=dr6 +max_cycles=400000

RUNS += top_midtrace
top_midtrace_BUILD := top
top_midtrace_ARGS := +seed=13 +test=midtrace +max_cycles=300000

RUNS += top_random_cfg
top_random_cfg_BUILD := top
top_random_cfg_ARGS := +seed=14 +test=random_cfg +max_cycles=300000

RUNS += top_counters
top_counters_BUILD := top
top_counters_ARGS := +seed=15 +test=counters +max_cycles=300000

RUNS += top_reset_select
top_reset_select_BUILD := top
top_reset_select_ARGS := +seed=16 +test=reset_select +max_cycles=200000

RUNS += top_irq
top_irq_BUILD := top
top_irq_ARGS := +seed=17 +test=irq +max_cycles=3000000

RUNS += top_random_cfg_b
top_random_cfg_b_BUILD := top
top_random_cfg_b_ARGS := +seed=18 +test=random_cfg +max_cycles=300000

RUNS += top_hostbp_select
top_hostbp_select_BUILD := top
top_hostbp_select_ARGS := +seed=19 +test=hostbp_select +max_cycles=400000

RUNS += top_reset_early_access
top_reset_early_access_BUILD := top
top_reset_early_access_ARGS := +seed=20 +test=reset_early_access +max_cycles=100000

# Servo lock through the closed-loop plant at 1 ms with traces flowing, from both ends of the offset range,
# and the time error over the 20 intervals after lock (about 1.7e7 cycles each, the longest runs of make test)
RUNS += top_servo_lock_max
top_servo_lock_max_BUILD := top
top_servo_lock_max_TIMEOUT := 3600
top_servo_lock_max_ARGS := +seed=61 +test=servo_lock +offset=max +window=20 +ref_interval=1000000 +max_cycles=30000000

RUNS += top_servo_lock_min
top_servo_lock_min_BUILD := top
top_servo_lock_min_TIMEOUT := 3600
top_servo_lock_min_ARGS := +seed=62 +test=servo_lock +offset=min +window=20 +ref_interval=1000000 +max_cycles=30000000

# The same over 200 intervals (about 1.1e8 cycles each, over an hour): run by name, not part of make test
top_servo_lock_max_long_BUILD := top
top_servo_lock_max_long_TIMEOUT := 36000
top_servo_lock_max_long_ARGS := +seed=63 +test=servo_lock +offset=max +window=200 +ref_interval=1000000 +max_cycles=130000000

top_servo_lock_min_long_BUILD := top
top_servo_lock_min_long_TIMEOUT := 36000
top_servo_lock_min_long_ARGS := +seed=64 +test=servo_lock +offset=min +window=200 +ref_interval=1000000 +max_cycles=130000000

# Servo lock at 100 us with the converters driven near, at and past full scale
RUNS += top_servo_fullscale
top_servo_fullscale_BUILD := top
top_servo_fullscale_ARGS := +seed=65 +test=servo_lock +fullscale +window=10 +ref_interval=100000 +max_cycles=3500000

RUNS += top_servo_fullscale_phase
top_servo_fullscale_phase_BUILD := top
top_servo_fullscale_phase_ARGS := $(top_servo_fullscale_ARGS) +phase_target
top_servo_fullscale_phase_XFAIL := bins that pair a small sample with a large one exceed the 4 mrad peak at full scale

# The same with the fading threshold at the specification's minimum for samples at full scale
RUNS += top_servo_fullscale_phase_rule
top_servo_fullscale_phase_rule_BUILD := top
top_servo_fullscale_phase_rule_ARGS := $(top_servo_fullscale_phase_ARGS) +fade_thresh=01012F9B

# Loop switched off so that LOCKED falls one cycle before, in and one cycle after a launch decision
RUNS += top_header_flag_edges
top_header_flag_edges_BUILD := top
top_header_flag_edges_ARGS := +seed=72 +test=servo_flag_edges +ref_interval=100000 +max_cycles=4000000

# Commanded steps: right after reset, across a seconds rollover, and into a window that is still open
RUNS += top_step_after_reset
top_step_after_reset_BUILD := top
top_step_after_reset_ARGS := +seed=66 +test=step_after_reset +max_cycles=20000

RUNS += top_step_rollover
top_step_rollover_BUILD := top
top_step_rollover_ARGS := +seed=67 +test=step_rollover +max_cycles=20000

RUNS += top_step_open_window
top_step_open_window_BUILD := top
top_step_open_window_ARGS := +seed=68 +test=step_open_window +max_cycles=200000

RUNS += top_step_open_window_nco
top_step_open_window_nco_BUILD := top
top_step_open_window_nco_ARGS := +seed=69 +test=step_open_window +nco_change +max_cycles=200000

# The same with a second-run increment 2^24 above the others, so that the cycle of the refused launch's load sets
# the NCO phase that the later pulses store
RUNS += top_step_open_window_nco_phase
top_step_open_window_nco_phase_BUILD := top
top_step_open_window_nco_phase_ARGS := +seed=71 +test=step_open_window +nco_change +nco_inc=31000000 +max_cycles=200000

RUNS += top_step_open_window_arm_tag
top_step_open_window_arm_tag_BUILD := top
top_step_open_window_arm_tag_ARGS := +seed=70 +test=step_open_window +arm_tag_rule +max_cycles=200000
