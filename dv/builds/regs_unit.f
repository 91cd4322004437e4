rtl/jd_pkg.sv
rtl/jd_ctrl_pkg.sv
rtl/jd_ctrl_counters.sv
rtl/jd_ctrl_check.sv
rtl/jd_ctrl_ring.sv
rtl/jd_ctrl_comp.sv
rtl/jd_control.sv
+incdir+dv/tb_regs
dv/tb_regs/jd_regs_dpi.c
dv/tb_regs/tb_regs_unit.sv
dv/coverage/jd_cov_monitors.sv
