-f rtl/jd_sim_models.f
rtl/jd_pkg.sv
rtl/jd_ram_sp.sv
rtl/jd_dc_pkg.sv
rtl/jd_dc_mul.sv
rtl/jd_pc_pkg.sv
rtl/jd_pc_twiddle.sv
rtl/jd_pc_delay.sv
rtl/jd_pc_cmul.sv
rtl/jd_pc_fft_rotate.sv
rtl/jd_pc_fft_stage.sv
rtl/jd_pc_fft.sv
rtl/jd_pc_sched_pkg.sv
rtl/jd_pc_queue.sv
rtl/jd_pc_blocks.sv
rtl/jd_pc_hmem.sv
rtl/jd_pc_product.sv
rtl/jd_pc_spec.sv
rtl/jd_pc_round.sv
rtl/jd_pc_outbuf.sv
rtl/jd_pc_flags.sv
rtl/jd_pc_events.sv
rtl/jd_pc_output.sv
rtl/jd_pulse_compress.sv
dv/sva/jd_pc_sva.sv
+incdir+dv/env
+incdir+dv/tb_compress
dv/tb_compress/tb_compress_if.sv
dv/tb_compress/tb_compress_pkg.sv
dv/tb_compress/tb_compress.sv
dv/coverage/jd_cov_monitors.sv
