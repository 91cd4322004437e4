# State streamer testbench

BUILDS += streamer
streamer_TOP := tb_streamer

RUNS += streamer_order
streamer_order_BUILD := streamer
streamer_order_ARGS := +seed=3 +test=order

RUNS += streamer_order_seed2
streamer_order_seed2_BUILD := streamer
streamer_order_seed2_ARGS := +seed=17 +test=order

RUNS += streamer_latency_burst
streamer_latency_burst_BUILD := streamer
streamer_latency_burst_ARGS := +seed=5 +test=latency_burst

RUNS += streamer_dr3_slverr
streamer_dr3_slverr_BUILD := streamer
streamer_dr3_slverr_ARGS := +seed=7 +test=dr3_slverr

RUNS += streamer_dr3_awready
streamer_dr3_awready_BUILD := streamer
streamer_dr3_awready_ARGS := +seed=8 +test=dr3_awready

RUNS += streamer_dr12_1us
streamer_dr12_1us_BUILD := streamer
streamer_dr12_1us_ARGS := +seed=9 +test=dr12_1us

RUNS += streamer_dr12_3us
streamer_dr12_3us_BUILD := streamer
streamer_dr12_3us_ARGS := +seed=10 +test=dr12_3us

RUNS += streamer_superseded
streamer_superseded_BUILD := streamer
streamer_superseded_ARGS := +seed=11 +test=superseded

RUNS += streamer_superseded_aw
streamer_superseded_aw_BUILD := streamer
streamer_superseded_aw_ARGS := +seed=12 +test=superseded_aw

RUNS += streamer_rerr
streamer_rerr_BUILD := streamer
streamer_rerr_ARGS := +seed=13 +test=rerr

RUNS += streamer_reinit
streamer_reinit_BUILD := streamer
streamer_reinit_ARGS := +seed=14 +test=reinit

RUNS += streamer_drain
streamer_drain_BUILD := streamer
streamer_drain_ARGS := +seed=15 +test=drain

RUNS += streamer_reset_mid
streamer_reset_mid_BUILD := streamer
streamer_reset_mid_ARGS := +seed=16 +test=reset_mid

RUNS += streamer_wfirst
streamer_wfirst_BUILD := streamer
streamer_wfirst_ARGS := +seed=18 +test=wfirst

RUNS += streamer_raw_garbage
streamer_raw_garbage_BUILD := streamer
streamer_raw_garbage_ARGS := +seed=19 +test=raw_garbage

RUNS += streamer_throughput
streamer_throughput_BUILD := streamer
streamer_throughput_ARGS := +seed=21 +test=throughput

RUNS += streamer_stress
streamer_stress_BUILD := streamer
streamer_stress_ARGS := +seed=23 +test=stress

RUNS += streamer_stress_seed2
streamer_stress_seed2_BUILD := streamer
streamer_stress_seed2_ARGS := +seed=24 +test=stress

RUNS += streamer_stress_seed3
streamer_stress_seed3_BUILD := streamer
streamer_stress_seed3_ARGS := +seed=37 +test=stress

RUNS += streamer_edge_rbeat
streamer_edge_rbeat_BUILD := streamer
streamer_edge_rbeat_ARGS := +seed=25 +test=edge_rbeat

RUNS += streamer_drain_sweep
streamer_drain_sweep_BUILD := streamer
streamer_drain_sweep_ARGS := +seed=26 +test=drain_sweep

RUNS += streamer_edge_ar
streamer_edge_ar_BUILD := streamer
streamer_edge_ar_ARGS := +seed=27 +test=edge_ar

RUNS += streamer_reset_noreinit
streamer_reset_noreinit_BUILD := streamer
streamer_reset_noreinit_ARGS := +seed=28 +test=reset_noreinit

RUNS += streamer_map_deadline
streamer_map_deadline_BUILD := streamer
streamer_map_deadline_ARGS := +seed=29 +test=map_deadline
