# PPS servo with the time base, the scheduler and the timing plant

BUILDS += servo
servo_TOP := tb_servo

$(call test_run,servo_plant,servo,+test=plant +seed=21 +offset=max +ref_interval=100000 +max_cycles=2000000)

# Lock and time error at 1 ms over 200 intervals after lock (about 1.2e8 cycles, about 5 minutes each):
# run by name, with a longer wall-clock limit
$(call named_run,servo_lock_max,servo,+test=lock +seed=31 +offset=max +max_cycles=130000000)
servo_lock_max_TIMEOUT := 5400

$(call named_run,servo_lock_min,servo,+test=lock +seed=32 +offset=min +max_cycles=130000000)
servo_lock_min_TIMEOUT := 5400

$(call named_run,servo_lock_s33,servo,+test=lock +seed=33 +max_cycles=130000000)
servo_lock_s33_TIMEOUT := 5400

$(call named_run,servo_lock_s34,servo,+test=lock +seed=34 +max_cycles=130000000)
servo_lock_s34_TIMEOUT := 5400

# The same limits over the first 20 intervals after lock, at both ends of the offset range
$(call test_run,servo_lock_short_max,servo,+test=lock +seed=35 +offset=max +window=20 +max_cycles=35000000)
$(call test_run,servo_lock_short_min,servo,+test=lock +seed=36 +offset=min +window=20 +max_cycles=35000000)

# Directed cases at a 100 us interval with the loop gains scaled to it, except holdover at 1 ms
$(call test_run,servo_missing,servo,+test=missing +seed=41 +ref_interval=100000 +max_cycles=6000000)
$(call test_run,servo_doubled,servo,+test=doubled +seed=42 +ref_interval=100000 +max_cycles=8000000)
$(call test_run,servo_glitch,servo,+test=glitch +seed=43 +ref_interval=100000 +max_cycles=6000000)
$(call test_run,servo_outside,servo,+test=outside +seed=44 +ref_interval=100000 +max_cycles=6000000)
$(call test_run,servo_holdover,servo,+test=holdover +seed=45 +offset=min +max_cycles=60000000)
$(call test_run,servo_rollover_forward,servo,+test=rollover_forward +seed=46 +ref_interval=100000 +max_cycles=5000000)
$(call test_run,servo_rollover_backward,servo,+test=rollover_backward +seed=47 +ref_interval=100000 +max_cycles=5000000)
$(call test_run,servo_step_launch,servo,+test=step_launch +seed=48 +ref_interval=100000 +max_cycles=5000000)
$(call test_run,servo_toggle,servo,+test=toggle +seed=49 +ref_interval=100000 +max_cycles=6000000)
$(call test_run,servo_phase_jump,servo,+test=phase_jump +seed=50 +ref_interval=100000 +max_cycles=6000000)
$(call test_run,servo_ts_carry,servo,+test=ts_carry +seed=53 +ref_interval=100000 +des_latency=0 +max_cycles=2000000)

# Acquisition drift of exactly half an interval, with a 2 ns addend so that the edges fall on whole bins
$(call test_run,servo_acq_half,servo,+test=acq_half +seed=54 +ref_interval=50000 +addend_ns=2 +offset=zero \
	+walk_ppb=0 +max_cycles=300000)
$(call test_run,servo_acq_half_neg,servo,+test=acq_half_neg +seed=55 +ref_interval=50000 +addend_ns=2 +offset=zero \
	+walk_ppb=0 +max_cycles=300000)

# Top level: flags, counters and a reference loss at 100 us, and lock at 1 ms (about 6e6 cycles when it locks)
$(call test_run,servo_top_flags,top,+seed=51 +test=servo_lock +servo_loss +ref_interval=100000 +max_cycles=3000000)

# Top level: whole-second steps through CMD.STEP while locked at 100 us, with the VCXO fed from the DAC pins
$(call test_run,servo_top_whole_second,top,+seed=57 +test=servo_lock +whole_steps +ref_interval=100000 \
	+max_cycles=3000000)

# Top level: raise, mask, clear and raise again every servo interrupt at 100 us, with shaped reference edges
$(call test_run,servo_top_irq,top,+seed=56 +test=servo_irq +ref_interval=100000 +max_cycles=8000000)

$(call test_run,servo_top_lock,top,+seed=52 +test=servo_lock +ref_interval=1000000 +max_cycles=18000000)

# DAC words behind a busy frame: frames of 12,800 cycles against a 10 us interval
$(call test_run,servo_dac_busy,servo,+test=dac_busy +seed=61 +ref_interval=10000 +dac_div=255 +max_cycles=400000)

# LOCK_COUNT and LOSS_COUNT at 0, and LOCK_THRESH at 0
$(call test_run,servo_count_zero,servo,+test=zero_settings +seed=62 +ref_interval=100000 +lock_count=0 +loss_count=0 \
	+max_cycles=4000000)
$(call test_run,servo_thresh_zero,servo,+test=zero_settings +seed=63 +ref_interval=100000 +lock_thresh=0 \
	+max_cycles=3000000)

# Reference loss with AVG_LOG2 at 0 and at its maximum of 15
$(call test_run,servo_avg_zero,servo,+test=avg_ends +seed=64 +ref_interval=100000 +avg_log2=0 +max_cycles=5000000)
$(call test_run,servo_avg_max,servo,+test=avg_ends +seed=65 +ref_interval=100000 +avg_log2=15 +max_cycles=5000000)

# Edges on the acceptance window's limits and one bin beyond, with a 2 ns addend so that edges fall on whole bins
$(call test_run,servo_accept_edges,servo,+test=accept_edges +seed=66 +ref_interval=100000 +addend_ns=2 +offset=zero \
	+walk_ppb=0 +accept_win=1 +lock_thresh=257 +max_cycles=6000000)

# A timestamp arriving in the cycle of an interval end, and one cycle before it
$(call test_run,servo_edge_at_end,servo,+test=edge_at_end +seed=67 +ref_interval=50000 +addend_ns=2 +offset=zero \
	+walk_ppb=0 +end_offset=0 +max_cycles=400000)
$(call test_run,servo_edge_before_end,servo,+test=edge_at_end +seed=68 +ref_interval=50000 +addend_ns=2 +offset=zero \
	+walk_ppb=0 +end_offset=-1 +max_cycles=400000)

# The acquisition step held behind a software step of one second, and whole-second steps while locked
$(call test_run,servo_held_step,servo,+test=held_step +seed=69 +ref_interval=100000 +max_cycles=4000000)
$(call test_run,servo_whole_second,servo,+test=whole_second +seed=70 +ref_interval=100000 +max_cycles=5000000)

# A 15 ns reference phase jump that holds the DAC word at 0, then recovery under a predicted overshoot bound
$(call test_run,servo_windup,servo,+test=windup +seed=71 +ref_interval=100000 +offset=max +max_cycles=9000000)

# The reference lost again before the acquisition pair of its return is complete
$(call test_run,servo_second_loss,servo,+test=second_loss +seed=72 +ref_interval=100000 +max_cycles=6000000)

# Reference loss in the acquisition states: no reference from loop on, a loss after the first edge, and a loss
# from TRACK before lock
$(call test_run,servo_cold_loss,servo,+test=cold_loss +seed=73 +ref_interval=100000 +max_cycles=3000000)
$(call test_run,servo_first_loss,servo,+test=first_loss +seed=74 +ref_interval=100000 +max_cycles=3000000)
$(call test_run,servo_track_loss,servo,+test=track_loss +seed=75 +ref_interval=100000 +max_cycles=3500000)

# The loop switched off after the first acquisition edge and during the step
$(call test_run,servo_off_acquiring,servo,+test=off_acquiring +seed=76 +ref_interval=100000 +max_cycles=4000000)

# An edge out of range while locked, with a window of 40 us so that it is used
$(call test_run,servo_locked_range,servo,+test=locked_range +seed=77 +ref_interval=100000 +accept_win=40000 \
	+max_cycles=5000000)

# A timestamp arriving in the cycle of the interval end that completes a loss from LOCKED, at +2 ppm so that the
# averaged word differs from the loop words, and with a 2 ns addend and no walk so that the edge falls in its bin
$(call test_run,servo_loss_at_end,servo,+test=loss_at_end +seed=78 +ref_interval=100000 +addend_ns=2 +offset=max \
	+walk_ppb=0 +max_cycles=5000000)

# Top level: loop on with no reference for five intervals, then lock at 100 us
$(call test_run,servo_top_cold_loss,top,+seed=58 +test=servo_lock +cold_loss +ref_interval=100000 +max_cycles=3000000)
