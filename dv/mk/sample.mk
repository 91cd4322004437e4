# Sample-path tests at the top level

$(call test_run,win_overlap,top,+seed=41 +test=win_overlap +max_cycles=200000)
$(call test_run,nco_retune_off0,top,+seed=42 +test=nco_retune +win_offset=0 +max_cycles=200000)
$(call test_run,nco_retune_off2,top,+seed=43 +test=nco_retune +win_offset=2 +max_cycles=200000)
$(call test_run,nco_retune_off60,top,+seed=46 +test=nco_retune +win_offset=60 +max_cycles=200000)
$(call test_run,nco_retune_off120,top,+seed=47 +test=nco_retune +win_offset=120 +max_cycles=200000)
$(call test_run,win_pending,top,+seed=44 +test=win_overlap +win_pending=1 +max_cycles=200000)
$(call test_run,win_pending_irq,top,+seed=45 +test=win_overlap +win_pending=1 +irq_protocol +max_cycles=300000)
$(call test_run,carrier_shift,top,+seed=48 +test=carrier_shift +max_cycles=200000)
$(call test_run,full_scale_servo,top,+seed=49 +test=full_scale +ref_interval=100000 +rms=12000 +trim_gain=24576 \
	+expect_ovr +max_cycles=400000)
$(call test_run,near_full_scale_servo,top,+seed=50 +test=full_scale +ref_interval=100000 +rms=2300 +max_cycles=400000)
$(call test_run,win_pending_nco,top,+seed=51 +test=win_pending_nco +max_cycles=200000)
