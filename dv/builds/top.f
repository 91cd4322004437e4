-f rtl/jd_sim_models.f
-f rtl/jd_top.f
dv/sva/jd_time_base_sva.sv
dv/sva/jd_pc_sva.sv
+incdir+dv/harness
+incdir+dv/env
+incdir+dv/tb_top
dv/env/jd_regs_pkg.sv
dv/env/jd_env_pkg.sv
dv/tb_top/tb_top_if.sv
dv/tb_top/jd_top_tests_pkg.sv
dv/tb_top/tb_top.sv
// Compile the code that runs every cycle at -O2, which makes the runs about a fifth faster and leaves the build
// time as it was at -O1. Keep the test sequences in class methods: module tasks with timing controls are
// inlined into one coroutine that gcc at -O1 takes over 15 minutes to compile.
-MAKEFLAGS OPT_FAST=-O2
dv/coverage/jd_cov_monitors.sv
