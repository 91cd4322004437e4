[tasks]
pc_latency
pc_buffer
pc_queue
pc_latency_prove
reach_pc_output
reach_pc_queue
reach_pc_pair

[options]
pc_latency: mode bmc
pc_latency: depth 108
pc_buffer: mode bmc
pc_buffer: depth 130
pc_queue: mode bmc
pc_queue: depth 260
pc_latency_prove: mode prove
pc_latency_prove: depth 2
reach_pc_output: mode bmc
reach_pc_output: depth 200
reach_pc_output: expect fail
reach_pc_output: vcd off
reach_pc_queue: mode bmc
reach_pc_queue: depth 250
reach_pc_queue: expect fail
reach_pc_queue: vcd off
reach_pc_pair: mode bmc
reach_pc_pair: depth 140
reach_pc_pair: expect fail
reach_pc_pair: vcd off
multiclock off

[engines]
# Merge equivalent registers and rewrite before bmc3, which reaches the same depth four to six
# times faster and finds the reach failures at the same step
pc_latency: abc scorr; dc2; bmc3
pc_buffer: abc scorr; dc2; bmc3
pc_queue: abc bmc3
pc_latency_prove: smtbmc yices
reach_pc_output: abc bmc3
reach_pc_queue: abc bmc3
reach_pc_pair: abc bmc3

[script]
pc_latency: read_slang -D SYNTHESIS -D JD_COMP_LENGTH=16 -D LATENCY --top jd_pc_formal jd_pkg.sv jd_ram_sp.sv fakeram7_256x256.sv fakeram_256x64.sv fakeram_256x128.sv fakeram7_2048x39.sv jd_dc_pkg.sv jd_dc_mul_csa.sv jd_dc_mul.sv jd_pc_pkg.sv jd_pc_twiddle.sv jd_pc_delay.sv jd_pc_cmul.sv jd_pc_fft_rotate.sv jd_pc_fft_stage.sv jd_pc_fft.sv jd_pc_sched_pkg.sv jd_pc_queue.sv jd_pc_blocks.sv jd_pc_hmem.sv jd_pc_product.sv jd_pc_spec.sv jd_pc_round.sv jd_pc_outbuf.sv jd_pc_flags.sv jd_pc_events.sv jd_pc_output.sv jd_pulse_compress.sv jd_pc_formal.sv
pc_latency_prove: read_slang -D SYNTHESIS -D JD_COMP_LENGTH=64 -D INDUCTION -D LATENCY -D EVENTS --top jd_pc_formal jd_pkg.sv jd_ram_sp.sv fakeram7_256x256.sv fakeram_256x64.sv fakeram_256x128.sv fakeram7_2048x39.sv jd_dc_pkg.sv jd_dc_mul_csa.sv jd_dc_mul.sv jd_pc_pkg.sv jd_pc_twiddle.sv jd_pc_delay.sv jd_pc_cmul.sv jd_pc_fft_rotate.sv jd_pc_fft_stage.sv jd_pc_fft.sv jd_pc_sched_pkg.sv jd_pc_queue.sv jd_pc_blocks.sv jd_pc_hmem.sv jd_pc_product.sv jd_pc_spec.sv jd_pc_round.sv jd_pc_outbuf.sv jd_pc_flags.sv jd_pc_events.sv jd_pc_output.sv jd_pulse_compress.sv jd_pc_formal.sv
pc_buffer: read_slang -D SYNTHESIS -D JD_COMP_LENGTH=16 -D BUFFER -D BLOCKS --top jd_pc_formal jd_pkg.sv jd_ram_sp.sv fakeram7_256x256.sv fakeram_256x64.sv fakeram_256x128.sv fakeram7_2048x39.sv jd_dc_pkg.sv jd_dc_mul_csa.sv jd_dc_mul.sv jd_pc_pkg.sv jd_pc_twiddle.sv jd_pc_delay.sv jd_pc_cmul.sv jd_pc_fft_rotate.sv jd_pc_fft_stage.sv jd_pc_fft.sv jd_pc_sched_pkg.sv jd_pc_queue.sv jd_pc_blocks.sv jd_pc_hmem.sv jd_pc_product.sv jd_pc_spec.sv jd_pc_round.sv jd_pc_outbuf.sv jd_pc_flags.sv jd_pc_events.sv jd_pc_output.sv jd_pulse_compress.sv jd_pc_formal.sv
pc_queue: read_slang -D SYNTHESIS -D JD_COMP_LENGTH=64 -D EVENTS --top jd_pc_formal jd_pkg.sv jd_ram_sp.sv fakeram7_256x256.sv fakeram_256x64.sv fakeram_256x128.sv fakeram7_2048x39.sv jd_dc_pkg.sv jd_dc_mul_csa.sv jd_dc_mul.sv jd_pc_pkg.sv jd_pc_twiddle.sv jd_pc_delay.sv jd_pc_cmul.sv jd_pc_fft_rotate.sv jd_pc_fft_stage.sv jd_pc_fft.sv jd_pc_sched_pkg.sv jd_pc_queue.sv jd_pc_blocks.sv jd_pc_hmem.sv jd_pc_product.sv jd_pc_spec.sv jd_pc_round.sv jd_pc_outbuf.sv jd_pc_flags.sv jd_pc_events.sv jd_pc_output.sv jd_pulse_compress.sv jd_pc_formal.sv
reach_pc_output: read_slang -D SYNTHESIS -D JD_COMP_LENGTH=16 -D REACH_OUTPUT --top jd_pc_formal jd_pkg.sv jd_ram_sp.sv fakeram7_256x256.sv fakeram_256x64.sv fakeram_256x128.sv fakeram7_2048x39.sv jd_dc_pkg.sv jd_dc_mul_csa.sv jd_dc_mul.sv jd_pc_pkg.sv jd_pc_twiddle.sv jd_pc_delay.sv jd_pc_cmul.sv jd_pc_fft_rotate.sv jd_pc_fft_stage.sv jd_pc_fft.sv jd_pc_sched_pkg.sv jd_pc_queue.sv jd_pc_blocks.sv jd_pc_hmem.sv jd_pc_product.sv jd_pc_spec.sv jd_pc_round.sv jd_pc_outbuf.sv jd_pc_flags.sv jd_pc_events.sv jd_pc_output.sv jd_pulse_compress.sv jd_pc_formal.sv
reach_pc_queue: read_slang -D SYNTHESIS -D JD_COMP_LENGTH=64 -D REACH_QUEUE --top jd_pc_formal jd_pkg.sv jd_ram_sp.sv fakeram7_256x256.sv fakeram_256x64.sv fakeram_256x128.sv fakeram7_2048x39.sv jd_dc_pkg.sv jd_dc_mul_csa.sv jd_dc_mul.sv jd_pc_pkg.sv jd_pc_twiddle.sv jd_pc_delay.sv jd_pc_cmul.sv jd_pc_fft_rotate.sv jd_pc_fft_stage.sv jd_pc_fft.sv jd_pc_sched_pkg.sv jd_pc_queue.sv jd_pc_blocks.sv jd_pc_hmem.sv jd_pc_product.sv jd_pc_spec.sv jd_pc_round.sv jd_pc_outbuf.sv jd_pc_flags.sv jd_pc_events.sv jd_pc_output.sv jd_pulse_compress.sv jd_pc_formal.sv
reach_pc_pair: read_slang -D SYNTHESIS -D JD_COMP_LENGTH=16 -D REACH_PAIR --top jd_pc_formal jd_pkg.sv jd_ram_sp.sv fakeram7_256x256.sv fakeram_256x64.sv fakeram_256x128.sv fakeram7_2048x39.sv jd_dc_pkg.sv jd_dc_mul_csa.sv jd_dc_mul.sv jd_pc_pkg.sv jd_pc_twiddle.sv jd_pc_delay.sv jd_pc_cmul.sv jd_pc_fft_rotate.sv jd_pc_fft_stage.sv jd_pc_fft.sv jd_pc_sched_pkg.sv jd_pc_queue.sv jd_pc_blocks.sv jd_pc_hmem.sv jd_pc_product.sv jd_pc_spec.sv jd_pc_round.sv jd_pc_outbuf.sv jd_pc_flags.sv jd_pc_events.sv jd_pc_output.sv jd_pulse_compress.sv jd_pc_formal.sv
prep -top jd_pc_formal

[files]
../../rtl/jd_pkg.sv
../../rtl/jd_ram_sp.sv
../../rtl/sim/fakeram7_256x256.sv
../../rtl/sim/fakeram_256x64.sv
../../rtl/sim/fakeram_256x128.sv
../../rtl/sim/fakeram7_2048x39.sv
../../rtl/jd_dc_pkg.sv
../../rtl/jd_dc_mul_csa.sv
../../rtl/jd_dc_mul.sv
../../rtl/jd_pc_pkg.sv
../../rtl/jd_pc_twiddle.sv
../../rtl/jd_pc_delay.sv
../../rtl/jd_pc_cmul.sv
../../rtl/jd_pc_fft_rotate.sv
../../rtl/jd_pc_fft_stage.sv
../../rtl/jd_pc_fft.sv
../../rtl/jd_pc_sched_pkg.sv
../../rtl/jd_pc_queue.sv
../../rtl/jd_pc_blocks.sv
../../rtl/jd_pc_hmem.sv
../../rtl/jd_pc_product.sv
../../rtl/jd_pc_spec.sv
../../rtl/jd_pc_round.sv
../../rtl/jd_pc_outbuf.sv
../../rtl/jd_pc_flags.sv
../../rtl/jd_pc_events.sv
../../rtl/jd_pc_output.sv
../../rtl/jd_pulse_compress.sv
jd_pc_formal.sv
