-f rtl/jd_sim_models.f
-f rtl/jd_top.f
+incdir+dv/env
dv/tb_pc_fft/tb_pc_fft_pkg.sv
dv/tb_pc_fft/tb_pc_fft_lane.sv
dv/tb_pc_fft/tb_pc_fft.sv
