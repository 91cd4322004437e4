# Register map through the top-level ports
BUILDS += regs
regs_TOP := tb_regs

RUNS += regs_top
regs_top_BUILD := regs
regs_top_ARGS := +seed=3 +regs_doc=doc/interface/registers.rst
regs_top_XFAIL :=
regs_top_POST :=

# Control unit with its neighbours modelled in the bench
BUILDS += regs_unit
regs_unit_TOP := tb_regs_unit
# Build without optimization: the bench's long test tasks are inlined at every call, and
# optimizing that code took over six minutes for a run of seconds
regs_unit_VFLAGS := -O0 -CFLAGS -O0

RUNS += regs_unit
regs_unit_BUILD := regs_unit
regs_unit_ARGS := +seed=5
regs_unit_XFAIL :=
regs_unit_POST :=
