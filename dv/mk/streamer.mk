# State streamer testbench

BUILDS += streamer
streamer_TOP := tb_streamer

$(call test_run,streamer_order,streamer,+seed=3 +test=order)
$(call test_run,streamer_order_seed2,streamer,+seed=17 +test=order)
$(call test_run,streamer_latency_burst,streamer,+seed=5 +test=latency_burst)
$(call test_run,streamer_dr3_slverr,streamer,+seed=7 +test=dr3_slverr)
$(call test_run,streamer_dr3_awready,streamer,+seed=8 +test=dr3_awready)
$(call test_run,streamer_dr12_1us,streamer,+seed=9 +test=dr12_1us)
$(call test_run,streamer_dr12_3us,streamer,+seed=10 +test=dr12_3us)
$(call test_run,streamer_superseded,streamer,+seed=11 +test=superseded)
$(call test_run,streamer_superseded_aw,streamer,+seed=12 +test=superseded_aw)
$(call test_run,streamer_rerr,streamer,+seed=13 +test=rerr)
$(call test_run,streamer_reinit,streamer,+seed=14 +test=reinit)
$(call test_run,streamer_drain,streamer,+seed=15 +test=drain)
$(call test_run,streamer_reset_mid,streamer,+seed=16 +test=reset_mid)
$(call test_run,streamer_wfirst,streamer,+seed=18 +test=wfirst)
$(call test_run,streamer_raw_garbage,streamer,+seed=19 +test=raw_garbage)
$(call test_run,streamer_throughput,streamer,+seed=21 +test=throughput)
$(call test_run,streamer_stress,streamer,+seed=23 +test=stress)
$(call test_run,streamer_stress_seed2,streamer,+seed=24 +test=stress)
$(call test_run,streamer_stress_seed3,streamer,+seed=37 +test=stress)
$(call test_run,streamer_edge_rbeat,streamer,+seed=25 +test=edge_rbeat)
$(call test_run,streamer_drain_sweep,streamer,+seed=26 +test=drain_sweep)
$(call test_run,streamer_edge_ar,streamer,+seed=27 +test=edge_ar)
$(call test_run,streamer_reset_noreinit,streamer,+seed=28 +test=reset_noreinit)
$(call test_run,streamer_map_deadline,streamer,+seed=29 +test=map_deadline)
