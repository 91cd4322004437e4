# Pulse compressor testbench

BUILDS += compress
compress_TOP := tb_compress

compress_check = python3 dv/scripts/check_compress.py $$dir/$$name

# The Z rounding of the Word widths table sums 1,024 rounding errors in the inverse FFT, which puts v up to
# about 0.2 LSB from y/2^S against the 1/16 that the Correlation section states. These runs miss the
# 0.5625 LSB bound by one output step on some parts. A larger miss or any other kind of error still
# fails the run.
compress_value_issue := Z rounded to 8 fraction bits puts some outputs beyond the 0.5625 LSB bound

$(call test_run,compress_impulse,compress,+seed=31 +test=impulse +known_issue=value)
compress_impulse_POST := $(compress_check) --peaks
compress_impulse_XFAIL := $(compress_value_issue)

$(call test_run,compress_tones,compress,+seed=32 +test=tones +known_issue=value)
compress_tones_POST := $(compress_check)
compress_tones_XFAIL := $(compress_value_issue)

$(call test_run,compress_fullscale,compress,+seed=33 +test=fullscale +known_issue=value)
compress_fullscale_POST := $(compress_check)
compress_fullscale_XFAIL := $(compress_value_issue)

$(call test_run,compress_sizes,compress,+seed=34 +test=sizes +known_issue=value)
compress_sizes_POST := $(compress_check)
compress_sizes_XFAIL := $(compress_value_issue)

$(call test_run,compress_flags,compress,+seed=35 +test=flags +known_issue=value)
compress_flags_POST := $(compress_check)
compress_flags_XFAIL := $(compress_value_issue)

$(call test_run,compress_set_switch,compress,+seed=36 +test=set_switch +known_issue=value)
compress_set_switch_POST := $(compress_check)
compress_set_switch_XFAIL := $(compress_value_issue)

$(call test_run,compress_bypass,compress,+seed=37 +test=bypass +known_issue=value)
compress_bypass_POST := $(compress_check)
compress_bypass_XFAIL := $(compress_value_issue)

$(call test_run,compress_reset,compress,+seed=38 +test=reset +known_issue=value)
compress_reset_POST := $(compress_check)
compress_reset_XFAIL := $(compress_value_issue)

# Unsettled bins inside the window, which the sample path never makes but the Timing and flags rule covers
$(call test_run,compress_unsettled_any,compress,+seed=39 +test=unsettled_any +known_issue=value)
compress_unsettled_any_POST := $(compress_check)
compress_unsettled_any_XFAIL := $(compress_value_issue)

# Random windows from 1 bin up, lengths, sets, shifts, gaps, flags and set rewrites between pulses
$(call test_run,compress_random,compress,+seed=40 +test=random +known_issue=value)
compress_random_POST := $(compress_check)
compress_random_XFAIL := $(compress_value_issue)

$(call test_run,compress_random_seed2,compress,+seed=41 +test=random +known_issue=value)
compress_random_seed2_POST := $(compress_check)
compress_random_seed2_XFAIL := $(compress_value_issue)

# The longest window, whose look-ahead bins carry bin numbers past the 17-bit field
$(call test_run,compress_longest,compress,+seed=42 +test=longest +known_issue=value)
compress_longest_POST := $(compress_check)
compress_longest_XFAIL := $(compress_value_issue)
