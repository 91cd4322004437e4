-f rtl/jd_sim_models.f
rtl/jd_pkg.sv
rtl/jd_ram_sp.sv
rtl/jd_stream_fail_map.sv
rtl/jd_stream_read.sv
rtl/jd_stream_write.sv
rtl/jd_state_streamer.sv
dv/tb_streamer/tb_streamer_if.sv
dv/tb_streamer/tb_streamer_pkg.sv
dv/tb_streamer/tb_streamer.sv
