-f rtl/jd_sim_models.f
-f rtl/jd_top.f
+incdir+dv/env
+incdir+dv/tb_top
dv/env/jd_regs_pkg.sv
dv/env/jd_env_pkg.sv
dv/tb_top/tb_top.sv
// Compile the testbench without optimization: gcc at -O1 spends over 15 minutes on its coroutine code
-CFLAGS -O0
