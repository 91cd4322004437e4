[tasks]
map
reach_hit
reach_map_stale

[options]
mode bmc
depth 112
multiclock off
reach_hit: expect fail
reach_map_stale: expect fail

[engines]
abc bmc3

[script]
map: read_slang -D FORMAL -U SYNTHESIS --top jd_stream_formal_map fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal_map.sv
reach_hit: read_slang -D FORMAL -U SYNTHESIS -D REACH_HIT --top jd_stream_formal_map fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal_map.sv
reach_map_stale: read_slang -D FORMAL -U SYNTHESIS -D REACH_MAP_STALE --top jd_stream_formal_map fakeram7_256x256.sv fakeram_256x64.sv jd_pkg.sv jd_ram_sp.sv jd_stream_fail_map.sv jd_stream_read.sv jd_stream_write.sv jd_state_streamer.sv jd_stream_formal_axi.sv jd_stream_formal_bench.sv jd_stream_formal_map.sv
prep -top jd_stream_formal_map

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
jd_stream_formal_map.sv
