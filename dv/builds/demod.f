-f rtl/jd_sim_models.f
rtl/jd_pkg.sv
rtl/jd_demod_pkg.sv
rtl/jd_demod_cordic.sv
rtl/jd_phase_demod.sv
+incdir+dv/env
dv/tb_demod/tb_demod_if.sv
dv/tb_demod/tb_demod_pkg.sv
dv/tb_demod/tb_demod.sv
dv/coverage/jd_cov_monitors.sv
