-f rtl/jd_sim_models.f
-f rtl/jd_top.f
+incdir+dv/harness
+incdir+dv/tb_regs
dv/tb_regs/jd_regs_dpi.c
dv/tb_regs/tb_regs.sv
dv/coverage/jd_cov_monitors.sv
