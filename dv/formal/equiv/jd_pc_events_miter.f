rtl/jd_pkg.sv
rtl/jd_pc_pkg.sv
rtl/jd_pc_sched_pkg.sv
rtl/jd_pc_queue.sv
rtl/jd_pc_events.sv
