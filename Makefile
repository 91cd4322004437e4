# Jackdaw-DAS build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

RTL_F := rtl/jd_top.f
SIM_MODELS_F := rtl/jd_sim_models.f
VERILATOR ?= verilator
# Group the generated C++ into the same four files whatever the job count, so that builds with
# different BUILD_JOBS share the compiler cache. Compile at -O1, which a bench file can raise for the
# code that runs every cycle (OPT_FAST) or, with -CFLAGS, for all of its code.
BUILD_JOBS ?= 4
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 --output-split 20000 --output-groups 4 \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -j $(BUILD_JOBS)

# Goals of this command, with the default goal named
GOALS := $(or $(MAKECMDGOALS),all)
WITH_TEST := $(filter test all,$(GOALS))

# Build the benches for make test and make run-NAME with line, branch and covergroup coverage.
# Every other goal builds without it unless COVERAGE=1 is given. The mutant copies take the
# setting of the command that runs them, so that their unchanged files come from the compiler
# cache.
COVERAGE ?= $(if $(WITH_TEST)$(filter run-%,$(GOALS)),1,0)
# Split the generated functions, because the one that registers the coverage points of the
# whole design otherwise takes gcc over 20 minutes at -O1.
COVERAGE_FLAGS := --coverage-line --coverage-user --output-split-cfuncs 500 dv/coverage/coverage.vlt
ifeq ($(COVERAGE),1)
VERILATOR_FLAGS += $(COVERAGE_FLAGS)
endif

# Compile through ccache when it is installed
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(shell command -v ccache 2> /dev/null)
endif
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

# Schedule the check goals of one command as one job graph on JOBS cores, so that the proofs and
# the mutants take the cores that the long runs of make test leave idle. With more than one goal,
# the output of each job is printed in one piece when it ends. A command with any other goal, or
# with its own -j, is left as it is.
CHECK_GOALS := all lint elab test coverage formal mutants
ifeq ($(filter-out $(CHECK_GOALS),$(GOALS))$(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS) $(if $(word 2,$(GOALS:all=lint elab test)),--output-sync=target)
endif

.PHONY: all lint elab test coverage model formal synth pnr mutants clean help
all: lint elab test

help:
	@echo "targets: lint elab test coverage model formal synth pnr pnr-summary pnr-keep gate-reset gate-smoke gate-e2e gate-chirp mutants clean"
	@echo "runs: make run-NAME, for example make -j2 run-top_smoke run-regs_top"
	@echo "coverage: merge and report the coverage data of the last make test (make test coverage)"

# Test runs: each dv/mk/*.mk fragment adds to BUILDS and RUNS. $(call test_run,NAME,BENCH,ARGS) declares a
# run of make test, and named_run one that is run by name only. NAME_TIMEOUT, NAME_POST and NAME_XFAIL follow
# the call where a run needs them.
BUILDS :=
RUNS :=
named_run = $(eval $(1)_BUILD := $(2))$(eval $(1)_ARGS := $(strip $(3)))
test_run = $(eval RUNS += $(1))$(call named_run,$(1),$(2),$(3))
include $(sort $(wildcard dv/mk/*.mk))

# Lint every shipped build with Verilator and slang. The reduced layouts of syn/config.mk and the
# forward engine at 64 are linted alone, where some package widths go unused.
lint:
	@echo "== lint: verilator -Wall"
	$(VERILATOR) --lint-only -Wall syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_top
	@echo "== lint: slang"
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_top
	@echo "== lint: reduced layouts of the matched filter and the phase demodulator"
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_dc_mf -GTaps=8
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_dc_mf -G Taps=8
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_phase_demod -GStages=1
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_phase_demod -G Stages=1
	@echo "== lint: reduced layouts of the compressor's FFT engines and its rotation and stage layouts"
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_pc_fft -GLength=64
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_pc_fft -G Length=64
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_pc_fft -GLength=16
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_pc_fft -G Length=16
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_pc_fft \
	  -GLength=16 -GInverse=1 -GInWidth=36 -GOutWidth=46 -GFracBits=12
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_pc_fft \
	  -G Length=16 -G Inverse=1 -G InWidth=36 -G OutWidth=46 -G FracBits=12
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_pc_fft_rotate \
	  -GLength=1024 -GPeriod=1024 -GInverse=1 -GInWidth=44 -GOutWidth=44 -GShift=22
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_pc_fft_rotate \
	  -G Length=1024 -G Period=1024 -G Inverse=1 -G InWidth=44 -G OutWidth=44 -G Shift=22
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_pc_fft_rotate \
	  -GLength=1024 -GPeriod=16 -GInverse=0 -GInWidth=30 -GOutWidth=30 -GShift=22
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_pc_fft_rotate \
	  -G Length=1024 -G Period=16 -G Inverse=0 -G InWidth=30 -G OutWidth=30 -G Shift=22
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_pc_fft_stage \
	  -GDelay=512 -GInWidth=15 -GRotate=0 -GRotateBit=0 -GInverse=0
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_pc_fft_stage \
	  -G Delay=512 -G InWidth=15 -G Rotate=0 -G RotateBit=0 -G Inverse=0
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM syn/lint.vlt -f $(SIM_MODELS_F) -f $(RTL_F) --top-module jd_pc_fft_stage \
	  -GDelay=512 -GInWidth=45 -GRotate=1 -GRotateBit=8 -GInverse=1
	slang --quiet -Wextra -Werror -f $(SIM_MODELS_F) -f $(RTL_F) --top jd_pc_fft_stage \
	  -G Delay=512 -G InWidth=45 -G Rotate=1 -G RotateBit=8 -G Inverse=1
	@echo "== lint: clean"

# Elaborate the whole design in Yosys
elab:
	@mkdir -p $(BUILD)/elab
	bash syn/elab.sh $(BUILD)/elab

# Build one simulation binary per entry of BUILDS
define build_rule
$(BUILD)/sim/$(1)/V$(1): FORCE
	@mkdir -p $(BUILD)/sim/$(1)
	@echo "== build $(1)"
	@$(VERILATOR) $(VERILATOR_FLAGS) $($(1)_VFLAGS) -Mdir $(BUILD)/sim/$(1) -f dv/builds/$(1).f \
	  --top-module $($(1)_TOP) -o V$(1) > $(BUILD)/sim/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/sim/$(1)/build.log; exit 1; }
endef
$(foreach b,$(BUILDS),$(eval $(call build_rule,$(b))))

FORCE:

# Run every test; known-issue runs are reported but do not fail the target
# Start the longest runs first, because the last of them ends make test. LONG_RUNS and then
# FIRST_RUNS list them longest first, and every other run follows in the order of its declaration.
LONG_RUNS := top_servo_lock_max top_servo_lock_min dr8_k10 dr8_k16
FIRST_RUNS := servo_top_lock servo_holdover servo_top_irq servo_top_flags top_throughput top_random_pps \
	servo_lock_short_max servo_lock_short_min top_servo_fullscale top_irq top_rand_draws top_random_cfg \
	launch_fullwindow top_random_cfg_b
result_of = $(foreach run,$(filter $(RUNS),$(1)),$(BUILD)/runs/$(run).result)
bench_of = $(if $($(1)_BUILD),$(BUILD)/sim/$($(1)_BUILD)/V$($(1)_BUILD))
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
LONG_BENCHES = $(call unique,$(foreach run,$(LONG_RUNS),$(call bench_of,$(run))))
RUN_BENCHES = $(LONG_BENCHES) $(filter-out $(LONG_BENCHES),$(sort $(foreach run,$(RUNS),$(call bench_of,$(run)))))

# Make starts its jobs in the order in which it walks the goals and their prerequisites, and it
# stops the walk at each job until a slot is free, so a job that becomes ready behind the stopped
# walk waits for every ready job after it. Beside make test, build the benches of the long runs
# first, and hold every other run, the proofs and the mutants until those benches are built. Then
# start the long runs, the proofs and the longest mutants, which make test lists among its own
# prerequisites when they are goals of the same command, so that their place in the walk does not
# depend on the order of the goals. The summary of make test waits for them.
HOLD = $(if $(WITH_TEST),$(LONG_BENCHES))
LEAD_JOBS = $(filter formal,$(GOALS))
LEAD_MUTANTS = $(if $(filter mutants,$(GOALS)),$(foreach id,$(filter $(MUTANT_IDS),$(FIRST_MUTANTS)),$(BUILD)/mutants/$(id).result))

.SECONDEXPANSION:
test: $(RUN_BENCHES) $(call result_of,$(LONG_RUNS)) $$(LEAD_JOBS) $(call result_of,$(FIRST_RUNS)) \
	$$(LEAD_MUTANTS) $(call result_of,$(filter-out $(LONG_RUNS) $(FIRST_RUNS),$(RUNS)))
	@bash dv/scripts/summary.sh $(BUILD)/runs $(RUNS)

define run_recipe
@RUN_TIMEOUT=$(or $($*_TIMEOUT),1500) bash dv/scripts/run.sh $* $(BUILD)/sim/$($*_BUILD)/V$($*_BUILD) "$($*_ARGS)" "$($*_XFAIL)" \
  '$($*_POST)' $(BUILD)/runs
endef

# Within make test and make run-NAME each run waits only for its own bench, so the long runs start
# early, and every run is made again even if its result is newer than the bench. Every bench is
# built once per command, however many runs use it. A result file asked for alone does not rebuild
# its bench.
CHAIN_RUNS ?= $(if $(WITH_TEST)$(filter run-%,$(GOALS)),1)
ifeq ($(CHAIN_RUNS),1)
$(BUILD)/runs/%.result: $$(call bench_of,$$*) FORCE | $$(if $$(filter $$*,$$(LONG_RUNS)),,$$(HOLD))
	$(run_recipe)
else
$(BUILD)/runs/%.result:
	$(run_recipe)
endif

# Runs by name: make run-NAME, or make -j run-NAME run-OTHER. Keep each result, which make would
# otherwise delete as an intermediate file, and fail the goal of a failed run.
$(foreach run,$(patsubst run-%,%,$(filter run-%,$(GOALS))),$(if $($(run)_BUILD),,$(error no run named $(run))))
.PRECIOUS: $(BUILD)/runs/%.result
run-%: $(BUILD)/runs/%.result
	@cat $<
	@grep -qxE 'PASS|XFAIL|XPASS' $<

# Merge the coverage data of the last make test and report lines, branches and cover points
coverage: $(WITH_TEST)
	python3 dv/scripts/coverage.py --runs-dir $(BUILD)/runs --out $(BUILD)/coverage \
	  --units dv/coverage/units.txt --exclusions dv/coverage/exclusions.txt \
	  --known-zero dv/coverage/known_zero.txt --covergroups dv/env/jd_coverage.svh --covergroups dv/coverage/jd_cov_monitors.sv $(RUNS)

model:
	bash dv/murphi/run.sh $(BUILD)/model

# Beside make test or make mutants, run two proofs at once
formal: | $(HOLD)
	$(if $(WITH_TEST)$(filter mutants,$(GOALS)),FORMAL_JOBS=$${FORMAL_JOBS:-2}) bash dv/formal/run.sh $(BUILD)/formal \
	  $(FORMAL_TASKS)

# One job per mutant, after the bench of its test, whose compiled files the copy takes from the
# compiler cache. The mutants whose build or run took longest in the last continuous-integration
# run start first.
FIRST_MUTANTS := M02 M03 M31 M05 M22 M15 M26
ifneq ($(filter mutants,$(GOALS)),)
MUTANT_ROWS := $(shell bash dv/scripts/mutants.sh list)
endif
MUTANT_IDS = $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))
mutant_test = $(lastword $(subst :, ,$(filter $(1):%,$(MUTANT_ROWS))))
ORDERED_MUTANTS = $(filter $(MUTANT_IDS),$(FIRST_MUTANTS)) $(filter-out $(FIRST_MUTANTS),$(MUTANT_IDS))

mutants: $(foreach id,$(ORDERED_MUTANTS),$(BUILD)/mutants/$(id).result)
	bash dv/scripts/mutants.sh summary $(BUILD)/mutants

$(BUILD)/mutants/%.result: $$(call bench_of,$$(call mutant_test,$$*)) FORCE | $$(HOLD)
	@COVERAGE=$(COVERAGE) bash dv/scripts/mutants.sh run $(BUILD)/mutants $*

synth:
	bash syn/flow.sh synth $(BUILD)/syn

pnr:
	bash syn/flow.sh pnr $(BUILD)/syn

# Summarize the unit layouts and simulate the netlist of make synth
.PHONY: pnr-summary pnr-keep gate-reset gate-smoke gate-e2e gate-chirp
GATE_NETLIST := $(BUILD)/syn/jd_top/results/asap7/jd_top/base/1_2_yosys.v

pnr-summary:
	python3 syn/pnr_summary.py $(BUILD)/syn --kept syn/layouts $(JD_DESIGN)

pnr-keep:
	python3 syn/pnr_keep.py $(BUILD)/syn syn/layouts $(JD_DESIGN)

gate-reset:
	bash syn/gate.sh reset $(GATE_NETLIST) $(BUILD)/gate/reset

gate-smoke:
	JOBS=$(JOBS) bash syn/gate.sh smoke $(GATE_NETLIST) $(BUILD)/gate/smoke

gate-e2e:
	bash syn/gate.sh e2e $(GATE_NETLIST) $(BUILD)/gate/smoke

gate-chirp:
	bash syn/gate.sh chirp $(GATE_NETLIST) $(BUILD)/gate/smoke

clean:
	rm -rf $(BUILD)

# Name the build of a run, for the mutant script
print-build-%:
	@echo $($*_BUILD)
