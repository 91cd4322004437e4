-f rtl/jd_sim_models.f
-f rtl/jd_top.f
dv/sva/jd_pc_sva.sv
+incdir+dv/env
+incdir+dv/tb_compress
dv/tb_compress/tb_compress_if.sv
dv/tb_compress/tb_compress_pkg.sv
dv/tb_compress/tb_compress.sv
dv/coverage/jd_cov_monitors.sv
