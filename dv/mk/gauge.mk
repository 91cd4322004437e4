# Gauge filter and trace packer tests at the top level

BUILDS += gauge
gauge_TOP := tb_gauge

$(call test_run,gauge,gauge,+seed=21 +test=gauge +max_cycles=400000)
$(call test_run,gauge_dr2,gauge,+seed=22 +test=dr2 +max_cycles=400000)
$(call test_run,gauge_dr2_hp,gauge,+seed=27 +test=dr2 +hp_k=4 +pulses=26 +max_cycles=600000)
$(call test_run,strain_saturation,gauge,+seed=23 +test=saturation +max_cycles=200000)
$(call test_run,hostbp,gauge,+seed=24 +test=hostbp +max_cycles=300000)

# DR-8 asks for 10^4 quiet pulses (5.3e7 cycles, 12 to 18 minutes each here), which does not fit the
# test budget. The listed runs take 2,000 quiet pulses, and the _long runs take the full 10^4 and are
# run by name only (make run-dr8_k10_long), with a wall-clock limit of 90 minutes.
$(call test_run,dr8_k10,gauge,+seed=25 +test=dr8 +hp_k=10 +pulses=2000 +max_cycles=12000000)
dr8_k10_TIMEOUT := 3000
dr8_k10_POST := python3 dv/scripts/check_highpass.py $$dir/$$name

$(call test_run,dr8_k16,gauge,+seed=26 +test=dr8 +hp_k=16 +pulses=2000 +max_cycles=12000000)
dr8_k16_TIMEOUT := 3000
dr8_k16_POST := python3 dv/scripts/check_highpass.py $$dir/$$name

$(call named_run,dr8_k10_long,gauge,+seed=25 +test=dr8 +hp_k=10 +pulses=10000 +max_cycles=56000000)
dr8_k10_long_TIMEOUT := 5400
dr8_k10_long_POST := python3 dv/scripts/check_highpass.py $$dir/$$name

$(call named_run,dr8_k16_long,gauge,+seed=26 +test=dr8 +hp_k=16 +pulses=10000 +max_cycles=56000000)
dr8_k16_long_TIMEOUT := 5400
dr8_k16_long_POST := python3 dv/scripts/check_highpass.py $$dir/$$name
