-f rtl/jd_sim_models.f
rtl/jd_pkg.sv
+incdir+dv/harness
+incdir+dv/env
+incdir+dv/tb_top
dv/env/jd_regs_pkg.sv
dv/env/jd_env_pkg.sv
dv/tb_top/tb_top_if.sv
dv/tb_top/jd_top_tests_pkg.sv
dv/tb_top/tb_top.sv
-CFLAGS -O1
