rtl/jd_pkg.sv
rtl/jd_rst_sync.sv
rtl/jd_ram_sp.sv
rtl/jd_cap_trim.sv
rtl/jd_cap_tp_check.sv
rtl/jd_adc_capture.sv
rtl/jd_dc_pkg.sv
rtl/jd_dc_sine_table.sv
rtl/jd_dc_mul_csa.sv
rtl/jd_dc_mul.sv
rtl/jd_dc_csd.sv
rtl/jd_dc_tree.sv
rtl/jd_dc_mixer.sv
rtl/jd_dc_hb1.sv
rtl/jd_dc_hb2.sv
rtl/jd_dc_mf.sv
rtl/jd_downconverter.sv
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
rtl/jd_demod_pkg.sv
rtl/jd_demod_cordic.sv
rtl/jd_phase_demod.sv
rtl/jd_stream_fail_map.sv
rtl/jd_stream_read.sv
rtl/jd_stream_write.sv
rtl/jd_state_streamer.sv
rtl/jd_gauge_filter.sv
rtl/jd_trace_packer.sv
rtl/jd_tb_pkg.sv
rtl/jd_tb_multiples.sv
rtl/jd_tb_window.sv
rtl/jd_tb_scale.sv
rtl/jd_tb_countdown.sv
rtl/jd_tb_pulse_word.sv
rtl/jd_tb_step.sv
rtl/jd_time_base.sv
rtl/jd_servo_edge.sv
rtl/jd_servo_dac.sv
rtl/jd_servo_error.sv
rtl/jd_servo_mul.sv
rtl/jd_servo_word.sv
rtl/jd_servo_fsm.sv
rtl/jd_pps_servo.sv
rtl/jd_sched_notice.sv
rtl/jd_sched_lead.sv
rtl/jd_pulse_scheduler.sv
rtl/jd_chirp_pkg.sv
rtl/jd_chirp_cos_table.sv
rtl/jd_chirp_lane.sv
rtl/jd_chirp_gen.sv
rtl/jd_ctrl_pkg.sv
rtl/jd_ctrl_counters.sv
rtl/jd_ctrl_check.sv
rtl/jd_ctrl_ring.sv
rtl/jd_ctrl_comp.sv
rtl/jd_control.sv
rtl/jd_top.sv
