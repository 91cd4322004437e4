-f rtl/jd_sim_models.f
-f rtl/jd_top.f
dv/tb_streamer/tb_streamer_if.sv
dv/tb_streamer/tb_streamer_pkg.sv
dv/tb_streamer/tb_streamer.sv
dv/sva/jd_stream_once_sva.sv
dv/coverage/jd_cov_monitors.sv
