[tasks]
map_bit
map_queue
reach_set
reach_full

[options]
map_bit: mode prove
map_bit: depth 8
map_queue: mode prove
map_queue: depth 8
reach_set: mode bmc
reach_set: depth 20
reach_set: expect fail
reach_set: vcd off
reach_full: mode bmc
reach_full: depth 20
reach_full: expect fail
reach_full: vcd off
multiclock off

[engines]
map_bit: smtbmc yices
map_queue: smtbmc yices
reach_set: abc bmc3
reach_full: abc bmc3

[script]
map_bit: read_slang -D FORMAL -U SYNTHESIS -D INDUCTION --top jd_fail_map_formal jd_ram_sp.sv jd_stream_fail_map.sv jd_fail_map_formal.sv
map_queue: read_slang -D FORMAL -U SYNTHESIS -D QUEUE_ONLY --top jd_fail_map_formal jd_ram_sp.sv jd_stream_fail_map.sv jd_fail_map_formal.sv
reach_set: read_slang -D FORMAL -U SYNTHESIS -D REACH_SET --top jd_fail_map_formal jd_ram_sp.sv jd_stream_fail_map.sv jd_fail_map_formal.sv
reach_full: read_slang -D FORMAL -U SYNTHESIS -D REACH_FULL --top jd_fail_map_formal jd_ram_sp.sv jd_stream_fail_map.sv jd_fail_map_formal.sv
prep -top jd_fail_map_formal

[files]
../../rtl/jd_ram_sp.sv
../../rtl/jd_stream_fail_map.sv
jd_fail_map_formal.sv
