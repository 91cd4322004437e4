[tasks]
order
sanity_reads
sanity_writes
reach_drop
reach_refused

[options]
order: mode prove
order: depth 8
sanity_reads: mode bmc
sanity_reads: depth 40
sanity_writes: mode bmc
sanity_writes: depth 90
reach_drop: mode bmc
reach_drop: depth 24
reach_refused: mode bmc
reach_refused: depth 290
sanity_reads: expect fail
sanity_writes: expect fail
reach_drop: expect fail
reach_refused: expect fail
sanity_reads: vcd off
sanity_writes: vcd off
reach_drop: vcd off
reach_refused: vcd off
multiclock off

[engines]
order: smtbmc bitwuzla
sanity_reads: abc bmc3
sanity_writes: abc bmc3
reach_drop: abc bmc3
# Check the pulse after a refused launch from step 268 on only. Its first record that was read
# is answered in step 273, and a run that checked every step had not passed step 252 in 15 minutes.
reach_refused: abc bmc3 -S 268

[script]
order: read_slang -D FORMAL -U SYNTHESIS --top jd_stream_formal fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal.sv
sanity_reads: read_slang -D SANITY_READS --top jd_stream_formal fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal.sv
sanity_writes: read_slang -D SANITY_WRITES --top jd_stream_formal fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal.sv
reach_drop: read_slang -D REACH_DROP --top jd_stream_formal fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal.sv
reach_refused: read_slang -D REACH_REFUSED --top jd_stream_formal fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal.sv
prep -top jd_stream_formal

[files]
../../rtl/sim/fakeram7_256x256.sv
../../rtl/sim/fakeram_256x64.sv
../../rtl/jd_pkg.sv
../../rtl/jd_ram_sp.sv
../../rtl/jd_stream_fail_map.sv
../../rtl/jd_stream_read.sv
../../rtl/jd_stream_write.sv
../../rtl/jd_state_streamer.sv
jd_stream_formal_axi.sv
jd_stream_formal_bench.sv
jd_stream_formal.sv
