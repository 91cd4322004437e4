[tasks]
once
reach_once
once_tight
once_prove
once_induct

[options]
once: mode bmc
once: depth 312
reach_once: mode bmc
reach_once: depth 312
reach_once: expect fail
reach_once: vcd off
once_tight: mode bmc
once_tight: depth 160
once_tight: expect fail
once_tight: vcd off
once_prove: mode prove
once_induct: mode prove
once_induct: depth 16
multiclock off

[engines]
once: abc bmc3
reach_once: abc bmc3
once_tight: abc bmc3
once_prove: abc pdr
once_induct: smtbmc yices

[script]
once: read_slang --top jd_stream_formal_once fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal_once.sv
reach_once: read_slang -D ONCE_REACH --top jd_stream_formal_once fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal_once.sv
once_tight: read_slang -D ONCE_PERIOD=112 --top jd_stream_formal_once fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal_once.sv
once_prove: read_slang --top jd_stream_formal_once fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal_once.sv
once_induct: read_slang -D ONCE_INDUCT -D FORMAL -U SYNTHESIS --top jd_stream_formal_once fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal_once.sv
prep -top jd_stream_formal_once
# Leave the read data of the small RAMs free in every cycle. It only decides between HIT and
# STALE, which no property here tells apart, and RAM words would be pulled into each step.
cutpoint t:$mem_v2 r:MEMID=*g_flops.mem_q %i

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
jd_stream_formal_once.sv
