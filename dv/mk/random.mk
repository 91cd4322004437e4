# Random-configuration runs that draw the constrained-random classes

RUNS += top_rand_draws
top_rand_draws_BUILD := top
top_rand_draws_ARGS := +seed=61 +test=rand_draws +draws=50 +max_cycles=2000000

RUNS += top_random_pps
top_random_pps_BUILD := top
top_random_pps_ARGS := +seed=62 +test=random_pps +ref_interval=100000 +max_cycles=8000000

RUNS += top_random_geom
top_random_geom_BUILD := top
top_random_geom_ARGS := +seed=63 +test=random_geom +max_cycles=400000

RUNS += top_random_mem
top_random_mem_BUILD := top
top_random_mem_ARGS := +seed=64 +test=random_mem +max_cycles=400000

# A second seed, whose draw holds the missing edges and the glitch that seed 62 does not draw
RUNS += top_random_pps_s65
top_random_pps_s65_BUILD := top
top_random_pps_s65_ARGS := +seed=65 +test=random_pps +ref_interval=100000 +max_cycles=8000000
