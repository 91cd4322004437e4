# Random-configuration runs that draw the constrained-random classes

$(call test_run,top_rand_draws,top,+seed=61 +test=rand_draws +draws=50 +max_cycles=2000000)
$(call test_run,top_random_pps,top,+seed=62 +test=random_pps +ref_interval=100000 +max_cycles=8000000)
$(call test_run,top_random_geom,top,+seed=63 +test=random_geom +max_cycles=400000)
$(call test_run,top_random_mem,top,+seed=64 +test=random_mem +max_cycles=400000)

# A second seed, whose draw holds the missing edges and the glitch that seed 62 does not draw
$(call test_run,top_random_pps_s65,top,+seed=65 +test=random_pps +ref_interval=100000 +max_cycles=8000000)
