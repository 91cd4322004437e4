-f rtl/jd_sim_models.f
rtl/jd_pkg.sv
rtl/jd_ram_sp.sv
rtl/jd_pc_pkg.sv
rtl/jd_pc_twiddle.sv
rtl/jd_pc_delay.sv
rtl/jd_pc_cmul.sv
rtl/jd_pc_fft_rotate.sv
rtl/jd_pc_fft_stage.sv
rtl/jd_pc_fft.sv
+incdir+dv/env
dv/tb_pc_fft/tb_pc_fft_pkg.sv
dv/tb_pc_fft/tb_pc_fft_lane.sv
dv/tb_pc_fft/tb_pc_fft.sv
