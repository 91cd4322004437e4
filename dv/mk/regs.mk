# Register map through the top-level ports
BUILDS += regs
regs_TOP := tb_regs

$(call test_run,regs_top,regs,+seed=3 +regs_doc=doc/interface/registers.rst)

# Control unit with its neighbours modelled in the bench
BUILDS += regs_unit
regs_unit_TOP := tb_regs_unit
# Build without optimization: the bench's long test tasks are inlined at every call, and
# optimizing that code took over six minutes for a run of seconds
regs_unit_VFLAGS := -O0 -CFLAGS -O0

$(call test_run,regs_unit,regs_unit,+seed=5)
