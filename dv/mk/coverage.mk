# Top-level runs added for the coverage plan

RUNS += cov_modes_phase
cov_modes_phase_BUILD := top
cov_modes_phase_ARGS := +seed=61 +test=cov_modes +out_mode=0 +max_cycles=400000

RUNS += cov_modes_rate
cov_modes_rate_BUILD := top
cov_modes_rate_ARGS := +seed=62 +test=cov_modes +out_mode=1 +max_cycles=400000

RUNS += cov_modes_raw
cov_modes_raw_BUILD := top
cov_modes_raw_ARGS := +seed=63 +test=cov_modes +out_mode=2 +max_cycles=400000

RUNS += cov_nco
cov_nco_BUILD := top
cov_nco_ARGS := +seed=64 +test=cov_nco +max_cycles=200000

RUNS += cov_arm_selection
cov_arm_selection_BUILD := top
cov_arm_selection_ARGS := +seed=65 +test=cov_arm_selection +max_cycles=200000
