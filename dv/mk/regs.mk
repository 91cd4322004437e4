# Register map through the top-level ports
BUILDS += regs
regs_TOP := tb_regs

$(call test_run,regs_top,regs,+seed=3 +regs_doc=doc/interface/registers.rst)

# A failing set applied and then armed, for each check, while disarmed, armed or disabled
$(call test_run,regs_apply_lock,regs,+seed=4 +test=apply_lock)

# Control unit with its neighbours modelled in the bench
BUILDS += regs_unit
regs_unit_TOP := tb_regs_unit
# Build without optimization: the bench's long test tasks are inlined at every call, and
# optimizing that code took over six minutes for a run of seconds
regs_unit_VFLAGS := -O0 -CFLAGS -O0

$(call test_run,regs_unit,regs_unit,+seed=5)

# Chirp and compression registers, their refusals, checks, busy sets and counters
$(call test_run,regs_unit_chirp_regs,regs_unit,+seed=21 +test=chirp_regs)
$(call test_run,regs_unit_chirp_checks,regs_unit,+seed=22 +test=chirp_checks)
$(call test_run,regs_unit_comp_sets,regs_unit,+seed=23 +test=comp_sets)
$(call test_run,regs_unit_comp_counters,regs_unit,+seed=24 +test=comp_counters)

# Cycle of an ARM decision that settles a pending APPLY
$(call test_run,regs_unit_apply_arm,regs_unit,+seed=25 +test=apply_arm)
