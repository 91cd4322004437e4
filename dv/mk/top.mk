# Top-level testbench runs

BUILDS += top
top_TOP := tb_top

$(call test_run,top_smoke,top,+seed=1 +test=smoke +max_cycles=20000)
$(call test_run,top_e2e,top,+seed=2 +test=e2e +max_cycles=400000)

$(call test_run,top_phase,top,+seed=3 +test=phase +max_cycles=400000)
top_phase_POST := python3 dv/scripts/check_phase.py $$dir/$$name

$(call test_run,top_throughput,top,+seed=4 +test=throughput +max_cycles=1600000)
$(call test_run,top_throughput_ideal,top,+seed=5 +test=throughput_ideal +max_cycles=200000)
$(call test_run,top_dr1,top,+seed=6 +test=dr1 +max_cycles=300000)
$(call test_run,top_gauge,top,+seed=7 +test=gauge +max_cycles=400000)
$(call test_run,top_hostbp,top,+seed=8 +test=hostbp +max_cycles=400000)
$(call test_run,top_corners,top,+seed=9 +test=corners +max_cycles=300000)
$(call test_run,top_dr2_l8,top,+seed=10 +test=dr2 +gauge=8 +max_cycles=300000)
$(call test_run,top_dr2_l64,top,+seed=12 +test=dr2 +gauge=64 +max_cycles=300000)
$(call test_run,top_dr6,top,+seed=11 +test=dr6 +max_cycles=400000)
$(call test_run,top_midtrace,top,+seed=13 +test=midtrace +max_cycles=300000)
$(call test_run,top_random_cfg,top,+seed=14 +test=random_cfg +max_cycles=300000)
$(call test_run,top_counters,top,+seed=15 +test=counters +max_cycles=300000)
$(call test_run,top_reset_select,top,+seed=16 +test=reset_select +max_cycles=200000)
$(call test_run,top_irq,top,+seed=17 +test=irq +max_cycles=3000000)
$(call test_run,top_random_cfg_b,top,+seed=18 +test=random_cfg +max_cycles=300000)
$(call test_run,top_hostbp_select,top,+seed=19 +test=hostbp_select +max_cycles=400000)
$(call test_run,top_reset_early_access,top,+seed=20 +test=reset_early_access +max_cycles=100000)

# ENABLE cleared and set again, with an ARM, while a launched pulse waits for its window
$(call test_run,top_reenable,top,+seed=111 +test=reenable +win_length=256 +max_cycles=200000)
$(call test_run,top_reenable_long,top,+seed=112 +test=reenable +win_length=2048 +max_cycles=200000)
$(call test_run,top_reenable_chirp,top,+seed=113 +test=reenable_chirp +win_length=2048 +max_cycles=250000)

# The same with T0 so close behind the drained pulse that the capture refuses the new run's first launch, at
# 2,048 bins, in gate mode at 12 us and, through the look-ahead and hop margin, in chirp mode at 16 us
$(call test_run,top_reenable_refused,top,+seed=114 +test=reenable_refused +max_cycles=200000)
$(call test_run,top_reenable_refused_chirp,top,+seed=115 +test=reenable_refused_chirp +max_cycles=250000)

# CMD.DISARM right after a launch, STATE_BASE moved to an area that no pulse has written and an ARM whose first
# launch is refused, so that the pulse after it reads records whose tag matches only by chance
$(call test_run,top_refused_unwritten,top,+seed=116 +test=refused_unwritten +max_cycles=200000)
$(call test_run,top_refused_unwritten_chirp,top,+seed=117 +test=refused_unwritten_chirp +max_cycles=250000)

# Servo lock through the closed-loop plant at 1 ms with traces flowing, from both ends of the offset range,
# and the time error over the 20 intervals after lock (about 1.7e7 cycles each, the longest runs of make test)
$(call test_run,top_servo_lock_max,top,+seed=61 +test=servo_lock +offset=max +window=20 +ref_interval=1000000 \
	+max_cycles=30000000)
top_servo_lock_max_TIMEOUT := 3600

$(call test_run,top_servo_lock_min,top,+seed=62 +test=servo_lock +offset=min +window=20 +ref_interval=1000000 \
	+max_cycles=30000000)
top_servo_lock_min_TIMEOUT := 3600

# The same over 200 intervals (about 1.1e8 cycles each, over an hour): run by name, not part of make test
$(call named_run,top_servo_lock_max_long,top,+seed=63 +test=servo_lock +offset=max +window=200 +ref_interval=1000000 \
	+max_cycles=130000000)
top_servo_lock_max_long_TIMEOUT := 36000

$(call named_run,top_servo_lock_min_long,top,+seed=64 +test=servo_lock +offset=min +window=200 +ref_interval=1000000 \
	+max_cycles=130000000)
top_servo_lock_min_long_TIMEOUT := 36000

# Servo lock at 100 us with the converters driven near, at and past full scale
$(call test_run,top_servo_fullscale,top,+seed=65 +test=servo_lock +fullscale +window=10 +ref_interval=100000 \
	+max_cycles=3500000)

$(call test_run,top_servo_fullscale_phase,top,$(top_servo_fullscale_ARGS) +phase_target)
top_servo_fullscale_phase_XFAIL := bins that pair a small sample with a large one exceed the 4 mrad peak at full scale

# The same with the fading threshold at the specification's minimum for samples at full scale
$(call test_run,top_servo_fullscale_phase_rule,top,$(top_servo_fullscale_phase_ARGS) +fade_thresh=01012F9B)

# Loop switched off so that LOCKED falls one cycle before, in and one cycle after a launch decision
$(call test_run,top_header_flag_edges,top,+seed=72 +test=servo_flag_edges +ref_interval=100000 +max_cycles=4000000)

# Commanded steps: right after reset, across a seconds rollover, and into a window that is still open
$(call test_run,top_step_after_reset,top,+seed=66 +test=step_after_reset +max_cycles=20000)
$(call test_run,top_step_rollover,top,+seed=67 +test=step_rollover +max_cycles=20000)
$(call test_run,top_step_open_window,top,+seed=68 +test=step_open_window +max_cycles=200000)
$(call test_run,top_step_open_window_nco,top,+seed=69 +test=step_open_window +nco_change +max_cycles=200000)

# The same with a second-run increment 2^24 above the others, so that the cycle of the refused launch's load sets
# the NCO phase that the later pulses store
$(call test_run,top_step_open_window_nco_phase,top,+seed=71 +test=step_open_window +nco_change +nco_inc=31000000 \
	+max_cycles=200000)

$(call test_run,top_step_open_window_arm_tag,top,+seed=70 +test=step_open_window +arm_tag_rule +max_cycles=200000)
