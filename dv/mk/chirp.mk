# Chirp-mode runs of the top-level testbench, each against the reference model

$(call test_run,chirp_smoke,top,+seed=81 +test=chirp_smoke +max_cycles=150000)

$(call test_run,chirp_phase,top,+seed=82 +test=chirp_phase +max_cycles=300000)
chirp_phase_POST := python3 dv/scripts/check_phase.py $$dir/$$name

# Five full 131,072-bin pulses and the drain of the sixth window
$(call test_run,chirp_throughput,top,+seed=83 +test=chirp_throughput +max_cycles=2400000)
chirp_throughput_TIMEOUT := 3600

$(call test_run,chirp_points,top,+seed=84 +test=chirp_points +max_cycles=150000)
$(call test_run,chirp_midtrace,top,+seed=85 +test=chirp_midtrace +max_cycles=300000)
$(call test_run,chirp_refused,top,+seed=86 +test=chirp_refused +max_cycles=200000)
$(call test_run,chirp_faded,top,+seed=87 +test=chirp_faded +max_cycles=200000)
$(call test_run,chirp_ovr_span,top,+seed=88 +test=chirp_ovr_span +max_cycles=200000)
$(call test_run,chirp_reset_midblock,top,+seed=89 +test=chirp_reset_midblock +max_cycles=250000)

# Gate, chirp, gate and chirp again, each mode written with the block drained
$(call test_run,chirp_mode_switch,top,+seed=90 +test=chirp_mode_switch +dac_latency=20 +max_cycles=400000)
