-f rtl/jd_sim_models.f
-f rtl/jd_top.f
+incdir+dv/harness
+incdir+dv/env
+incdir+dv/tb_gauge
dv/env/jd_regs_pkg.sv
dv/env/jd_env_pkg.sv
dv/tb_gauge/jd_gauge_pkg.sv
dv/tb_gauge/tb_gauge_if.sv
dv/tb_gauge/jd_gauge_tests_pkg.sv
dv/tb_gauge/tb_gauge.sv
dv/coverage/jd_cov_monitors.sv
