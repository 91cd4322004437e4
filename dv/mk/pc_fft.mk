# Pulse compressor FFT engine testbench

BUILDS += pc_fft
pc_fft_TOP := tb_pc_fft

$(call test_run,pc_fft_impulse,pc_fft,+seed=1 +test=impulse)
pc_fft_impulse_POST := python3 dv/scripts/check_fft.py $$dir/$$name

$(call test_run,pc_fft_tone,pc_fft,+seed=2 +test=tone)
pc_fft_tone_POST := python3 dv/scripts/check_fft.py $$dir/$$name

$(call test_run,pc_fft_random,pc_fft,+seed=3 +test=random)
pc_fft_random_POST := python3 dv/scripts/check_fft.py $$dir/$$name

$(call test_run,pc_fft_gaps,pc_fft,+seed=4 +test=gaps)
pc_fft_gaps_POST := python3 dv/scripts/check_fft.py $$dir/$$name
