# Chirped launch: transmitted waveform, launch timing, drain, compression sets and register rules

$(call test_run,top_dac_gate,top,+seed=81 +test=dac_gate +dac_latency=20 +max_cycles=200000)

# Smallest and largest DAC latency against both ends of the serializer latency
$(call test_run,top_dac_chirp_lat_d0_s0,top,+seed=82 +test=dac_chirp_lat +dac_latency=0 +ser_latency=0 \
	+max_cycles=200000)
$(call test_run,top_dac_chirp_lat_d0_s255,top,+seed=83 +test=dac_chirp_lat +dac_latency=0 +ser_latency=255 \
	+max_cycles=200000)
$(call test_run,top_dac_chirp_lat_d63_s0,top,+seed=84 +test=dac_chirp_lat +dac_latency=63 +ser_latency=0 \
	+max_cycles=200000)
$(call test_run,top_dac_chirp_lat_d63_s255,top,+seed=85 +test=dac_chirp_lat +dac_latency=63 +ser_latency=255 \
	+max_cycles=200000)

$(call test_run,top_chirp_drain,top,+seed=86 +test=chirp_drain +max_cycles=200000)
$(call test_run,top_chirp_set_switch,top,+seed=87 +test=chirp_set_switch +max_cycles=300000)
$(call test_run,top_chirp_apply_reject,top,+seed=88 +test=chirp_apply_reject +max_cycles=400000)
$(call test_run,top_chirp_regs,top,+seed=89 +test=chirp_regs +max_cycles=100000)

# Cancel with the DAC ahead of the gate, so that a cancelled launch has already sent samples
$(call test_run,top_chirp_disarm_cancel,top,+seed=90 +test=chirp_disarm_cancel +dac_latency=63 +ser_latency=0 \
	+max_cycles=400000)

# The exact cycles at which a drain of idle units ends and at which a cancel takes effect
$(call test_run,top_chirp_regs_idle_edge,top,+seed=91 +test=chirp_regs +idle_edge +max_cycles=100000)

$(call test_run,top_chirp_disarm_cancel_edge,top,+seed=92 +test=chirp_disarm_cancel +cancel_edge +dac_latency=63 \
	+ser_latency=0 +max_cycles=400000)

# Two launches at the shortest period, the second with another DAC_AMP, with launch 0's APPLY capture inside the
# first pulse's samples (DAC ahead of the gate) and before them (gate ahead of the DAC)
$(call test_run,top_dac_chirp_amp_d63_s0,top,+seed=93 +test=dac_amp_change +chirp +dac_latency=63 +ser_latency=0 \
	+max_cycles=150000)
$(call test_run,top_dac_chirp_amp_d0_s255,top,+seed=94 +test=dac_amp_change +chirp +dac_latency=0 +ser_latency=255 \
	+max_cycles=150000)
$(call test_run,top_dac_gate_amp_d63_s0,top,+seed=95 +test=dac_amp_change +dac_latency=63 +ser_latency=0 \
	+max_cycles=150000)
$(call test_run,top_dac_gate_amp_d0_s255,top,+seed=96 +test=dac_amp_change +dac_latency=0 +ser_latency=255 \
	+max_cycles=150000)

$(call test_run,top_chirp_comp_shift,top,+seed=97 +test=chirp_comp_shift +max_cycles=200000)
