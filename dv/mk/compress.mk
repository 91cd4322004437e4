# Pulse compressor testbench

BUILDS += compress
compress_TOP := tb_compress

compress_check = python3 dv/scripts/check_compress.py $$dir/$$name

$(call test_run,compress_impulse,compress,+seed=31 +test=impulse)
compress_impulse_POST := $(compress_check) --peaks

$(call test_run,compress_tones,compress,+seed=32 +test=tones)
compress_tones_POST := $(compress_check)

$(call test_run,compress_fullscale,compress,+seed=33 +test=fullscale)
compress_fullscale_POST := $(compress_check)

$(call test_run,compress_sizes,compress,+seed=34 +test=sizes)
compress_sizes_POST := $(compress_check)

$(call test_run,compress_flags,compress,+seed=35 +test=flags)
compress_flags_POST := $(compress_check)

$(call test_run,compress_set_switch,compress,+seed=36 +test=set_switch)
compress_set_switch_POST := $(compress_check)

$(call test_run,compress_bypass,compress,+seed=37 +test=bypass)
compress_bypass_POST := $(compress_check)

$(call test_run,compress_reset,compress,+seed=38 +test=reset)
compress_reset_POST := $(compress_check)

# Unsettled bins inside the window, which the sample path never makes but the Timing and flags rule covers
$(call test_run,compress_unsettled_any,compress,+seed=39 +test=unsettled_any)
compress_unsettled_any_POST := $(compress_check)

# Random windows from 1 bin up, lengths, sets, shifts, gaps, flags and set rewrites between pulses
$(call test_run,compress_random,compress,+seed=40 +test=random)
compress_random_POST := $(compress_check)

$(call test_run,compress_random_seed2,compress,+seed=41 +test=random)
compress_random_seed2_POST := $(compress_check)

# The longest window, whose look-ahead bins carry bin numbers past the 17-bit field
$(call test_run,compress_longest,compress,+seed=42 +test=longest)
compress_longest_POST := $(compress_check)

# Both ends of the shift range of the error bound with full-range H sets and full-scale input, most
# parts unclamped and away from zero
$(call test_run,compress_shift16,compress,+seed=43 +test=shift_end +comp_shift=16)
compress_shift16_POST := $(compress_check) --min-active 0.5

$(call test_run,compress_shift31,compress,+seed=44 +test=shift_end +comp_shift=31)
compress_shift31_POST := $(compress_check) --min-active 0.5
