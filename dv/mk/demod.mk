# Phase demodulator testbench

BUILDS += demod
demod_TOP := tb_demod

$(call test_run,demod_random,demod,+seed=11 +test=random)
$(call test_run,demod_random_seed2,demod,+seed=29 +test=random +pulses=80)
$(call test_run,demod_corners,demod,+seed=5 +test=corners)
