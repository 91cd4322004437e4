# Sample-path tests at the top level

RUNS += win_overlap
win_overlap_BUILD := top
win_overlap_ARGS := +seed=41 +test=win_overlap +max_cycles=200000

RUNS += nco_retune_off0
nco_retune_off0_BUILD := top
nco_retune_off0_ARGS := +seed=42 +test=nco_retune +win_offset=0 +max_cycles=200000

RUNS += nco_retune_off2
nco_retune_off2_BUILD := top
nco_retune_off2_ARGS := +seed=43 +test=nco_retune +win_offset=2 +max_cycles=200000

RUNS += nco_retune_off60
nco_retune_off60_BUILD := top
nco_retune_off60_ARGS := +seed=46 +test=nco_retune +win_offset=60 +max_cycles=200000

RUNS += nco_retune_off120
nco_retune_off120_BUILD := top
nco_retune_off120_ARGS := +seed=47 +test=nco_retune +win_offset=120 +max_cycles=200000

RUNS += win_pending
win_pending_BUILD := top
win_pending_ARGS := +seed=44 +test=win_overlap +win_pending=1 +max_cycles=200000

RUNS += win_pending_irq
win_pending_irq_BUILD := top
win_pending_irq_ARGS := +seed=45 +test=win_overlap +win_pending=1 +irq_protocol +max_cycles=300000

RUNS += carrier_shift
carrier_shift_BUILD := top
carrier_shift_ARGS := +seed=48 +test=carrier_shift +max_cycles=200000

RUNS += full_scale_servo
full_scale_servo_BUILD := top
full_scale_servo_ARGS := +seed=49 +test=full_scale +ref_interval=100000 +rms=12000 \
	+trim_gain=24576 +expect_ovr +max_cycles=400000

RUNS += near_full_scale_servo
near_full_scale_servo_BUILD := top
near_full_scale_servo_ARGS := +seed=50 +test=full_scale +ref_interval=100000 +rms=2300 \
	+max_cycles=400000

RUNS += win_pending_nco
win_pending_nco_BUILD := top
win_pending_nco_ARGS := +seed=51 +test=win_pending_nco +max_cycles=200000
