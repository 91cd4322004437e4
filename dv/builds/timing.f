-f rtl/jd_sim_models.f
-f rtl/jd_top.f
dv/sva/jd_time_base_sva.sv
+incdir+dv/harness
+incdir+dv/tb_timing
dv/tb_timing/tb_timing.sv
dv/coverage/jd_cov_monitors.sv
