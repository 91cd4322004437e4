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

RUNS += win_pending
win_pending_BUILD := top
win_pending_ARGS := +seed=44 +test=win_overlap +win_pending=1 +max_cycles=200000

RUNS += win_pending_irq
win_pending_irq_BUILD := top
win_pending_irq_ARGS := +seed=45 +test=win_overlap +win_pending=1 +irq_protocol +max_cycles=300000
