# Top-level runs added for the coverage plan

$(call test_run,cov_modes_phase,top,+seed=61 +test=cov_modes +out_mode=0 +max_cycles=400000)
$(call test_run,cov_modes_rate,top,+seed=62 +test=cov_modes +out_mode=1 +max_cycles=400000)
$(call test_run,cov_modes_raw,top,+seed=63 +test=cov_modes +out_mode=2 +max_cycles=400000)
$(call test_run,cov_nco,top,+seed=64 +test=cov_nco +max_cycles=200000)
$(call test_run,cov_arm_selection,top,+seed=65 +test=cov_arm_selection +max_cycles=200000)
