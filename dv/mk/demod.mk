# Phase demodulator testbench

BUILDS += demod
demod_TOP := tb_demod

RUNS += demod_random
demod_random_BUILD := demod
demod_random_ARGS := +seed=11 +test=random

RUNS += demod_random_seed2
demod_random_seed2_BUILD := demod
demod_random_seed2_ARGS := +seed=29 +test=random +pulses=80

RUNS += demod_corners
demod_corners_BUILD := demod
demod_corners_ARGS := +seed=5 +test=corners
