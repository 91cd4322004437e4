# PPS servo with the time base, the scheduler and the timing plant

BUILDS += servo
servo_TOP := tb_servo

RUNS += servo_plant
servo_plant_BUILD := servo
servo_plant_ARGS := +test=plant +seed=21 +offset=max +ref_interval=100000 +max_cycles=2000000

# Lock and time error at 1 ms over 200 intervals after lock (about 1.2e8 cycles each, about half an hour):
# run by name, with a longer wall-clock limit
servo_lock_max_BUILD := servo
servo_lock_max_TIMEOUT := 5400
servo_lock_max_ARGS := +test=lock +seed=31 +offset=max +max_cycles=130000000

servo_lock_min_BUILD := servo
servo_lock_min_TIMEOUT := 5400
servo_lock_min_ARGS := +test=lock +seed=32 +offset=min +max_cycles=130000000

servo_lock_s33_BUILD := servo
servo_lock_s33_TIMEOUT := 5400
servo_lock_s33_ARGS := +test=lock +seed=33 +max_cycles=130000000

servo_lock_s34_BUILD := servo
servo_lock_s34_TIMEOUT := 5400
servo_lock_s34_ARGS := +test=lock +seed=34 +max_cycles=130000000

# The same limits over the first 20 intervals after lock, at both ends of the offset range
RUNS += servo_lock_short_max
servo_lock_short_max_BUILD := servo
servo_lock_short_max_ARGS := +test=lock +seed=35 +offset=max +window=20 +max_cycles=35000000

RUNS += servo_lock_short_min
servo_lock_short_min_BUILD := servo
servo_lock_short_min_ARGS := +test=lock +seed=36 +offset=min +window=20 +max_cycles=35000000

# Directed cases at a 100 us interval with the loop gains scaled to it, except holdover at 1 ms
RUNS += servo_missing
servo_missing_BUILD := servo
servo_missing_ARGS := +test=missing +seed=41 +ref_interval=100000 +max_cycles=6000000

RUNS += servo_doubled
servo_doubled_BUILD := servo
servo_doubled_ARGS := +test=doubled +seed=42 +ref_interval=100000 +max_cycles=8000000

RUNS += servo_glitch
servo_glitch_BUILD := servo
servo_glitch_ARGS := +test=glitch +seed=43 +ref_interval=100000 +max_cycles=6000000

RUNS += servo_outside
servo_outside_BUILD := servo
servo_outside_ARGS := +test=outside +seed=44 +ref_interval=100000 +max_cycles=6000000

RUNS += servo_holdover
servo_holdover_BUILD := servo
servo_holdover_ARGS := +test=holdover +seed=45 +offset=min +max_cycles=60000000

RUNS += servo_rollover_forward
servo_rollover_forward_BUILD := servo
servo_rollover_forward_ARGS := +test=rollover_forward +seed=46 +ref_interval=100000 +max_cycles=5000000

RUNS += servo_rollover_backward
servo_rollover_backward_BUILD := servo
servo_rollover_backward_ARGS := +test=rollover_backward +seed=47 +ref_interval=100000 +max_cycles=5000000

RUNS += servo_step_launch
servo_step_launch_BUILD := servo
servo_step_launch_ARGS := +test=step_launch +seed=48 +ref_interval=100000 +max_cycles=5000000

RUNS += servo_toggle
servo_toggle_BUILD := servo
servo_toggle_ARGS := +test=toggle +seed=49 +ref_interval=100000 +max_cycles=6000000

RUNS += servo_phase_jump
servo_phase_jump_BUILD := servo
servo_phase_jump_ARGS := +test=phase_jump +seed=50 +ref_interval=100000 +max_cycles=6000000

RUNS += servo_ts_carry
servo_ts_carry_BUILD := servo
servo_ts_carry_ARGS := +test=ts_carry +seed=53 +ref_interval=100000 +des_latency=0 +max_cycles=2000000

# Acquisition drift of exactly half an interval, with a 2 ns addend so that the edges fall on whole bins
RUNS += servo_acq_half
servo_acq_half_BUILD := servo
servo_acq_half_ARGS := +test=acq_half +seed=54 +ref_interval=50000 +addend_ns=2 +offset=zero +walk_ppb=0 +max_cycles=300000

RUNS += servo_acq_half_neg
servo_acq_half_neg_BUILD := servo
servo_acq_half_neg_ARGS := +test=acq_half_neg +seed=55 +ref_interval=50000 +addend_ns=2 +offset=zero +walk_ppb=0 +max_cycles=300000

# Top level: flags, counters and a reference loss at 100 us, and lock at 1 ms (about 6e6 cycles when it locks)
RUNS += servo_top_flags
servo_top_flags_BUILD := top
servo_top_flags_ARGS := +seed=51 +test=servo_lock +servo_loss +ref_interval=100000 +max_cycles=3000000

# Top level: raise, mask, clear and raise again every servo interrupt at 100 us, with shaped reference edges
RUNS += servo_top_irq
servo_top_irq_BUILD := top
servo_top_irq_ARGS := +seed=56 +test=servo_irq +ref_interval=100000 +max_cycles=8000000

RUNS += servo_top_lock
servo_top_lock_BUILD := top
servo_top_lock_ARGS := +seed=52 +test=servo_lock +ref_interval=1000000 +max_cycles=18000000
