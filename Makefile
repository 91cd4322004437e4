# Jackdaw-DAS build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

RTL_F := rtl/jd_top.f
SIM_MODELS_F := rtl/jd_sim_models.f
VERILATOR ?= verilator
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 --output-split 20000 \
	-CFLAGS -O1 -j 4

# Build the benches for make test with line, branch and covergroup coverage. Every other goal,
# including the mutant builds that name a binary directly, builds without it unless COVERAGE=1
# is given.
COVERAGE ?= $(if $(filter test run-%,$(MAKECMDGOALS)),1,0)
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

# With SPLIT_BUILD=1, compile each generated C++ file on its own. Verilator otherwise compiles
# one file that includes all the others, which costs less for a single build but gives ccache
# nothing to reuse when a mutant changes one RTL line.
ifeq ($(SPLIT_BUILD),1)
VERILATOR_FLAGS += -MAKEFLAGS VM_PARALLEL_BUILDS=1
endif

.PHONY: all lint elab test coverage model formal synth pnr mutants clean help
all: lint elab test

help:
	@echo "targets: lint elab test coverage model formal synth pnr mutants clean"
	@echo "coverage: merge and report the coverage data of the last make test (make test coverage)"

# Test runs: each dv/mk/*.mk fragment adds to BUILDS and RUNS
BUILDS :=
RUNS :=
include $(sort $(wildcard dv/mk/*.mk))

# Lint every shipped build with Verilator and slang. The reduced layouts of syn/config.mk are
# linted alone, where some package widths go unused.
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
# Start the runs that have a longer time limit first, because they set the length of make test
SLOW_RUNS = $(foreach run,$(RUNS),$(if $($(run)_TIMEOUT),$(run)))
ORDERED_RUNS = $(SLOW_RUNS) $(filter-out $(SLOW_RUNS),$(RUNS))

test:
	@rm -rf $(BUILD)/runs && mkdir -p $(BUILD)/runs
	@$(MAKE) --no-print-directory -j$(JOBS) CHAIN_RUNS=1 COVERAGE=$(COVERAGE) $(addprefix $(BUILD)/runs/,$(addsuffix .result,$(ORDERED_RUNS)))
	@bash dv/scripts/summary.sh $(BUILD)/runs $(RUNS)

define run_recipe
@RUN_TIMEOUT=$(or $($*_TIMEOUT),1500) bash dv/scripts/run.sh $* $(BUILD)/sim/$($*_BUILD)/V$($*_BUILD) "$($*_ARGS)" "$($*_XFAIL)" \
  '$($*_POST)' $(BUILD)/runs
endef

# Within make test each run waits only for its own bench, so the long runs start early. A run
# asked for alone does not rebuild its bench.
ifeq ($(CHAIN_RUNS),1)
.SECONDEXPANSION:
$(BUILD)/runs/%.result: $$(BUILD)/sim/$$($$*_BUILD)/V$$($$*_BUILD)
	$(run_recipe)
else
$(BUILD)/runs/%.result:
	$(run_recipe)
endif

# Single run by name: make run-NAME
run-%:
	@mkdir -p $(BUILD)/runs
	@$(MAKE) --no-print-directory COVERAGE=$(COVERAGE) $(BUILD)/sim/$($*_BUILD)/V$($*_BUILD)
	@rm -f $(BUILD)/runs/$*.result
	@$(MAKE) --no-print-directory $(BUILD)/runs/$*.result
	@cat $(BUILD)/runs/$*.result

# Merge the coverage data of the last make test and report lines, branches and cover points
coverage:
	python3 dv/scripts/coverage.py --runs-dir $(BUILD)/runs --out $(BUILD)/coverage \
	  --units dv/coverage/units.txt --exclusions dv/coverage/exclusions.txt \
	  --known-zero dv/coverage/known_zero.txt --covergroups dv/env/jd_coverage.svh --covergroups dv/coverage/jd_cov_monitors.sv $(RUNS)

model:
	bash dv/murphi/run.sh $(BUILD)/model

formal:
	bash dv/formal/run.sh $(BUILD)/formal

mutants:
	bash dv/scripts/mutants.sh $(BUILD)/mutants

synth:
	bash syn/flow.sh synth $(BUILD)/syn

pnr:
	bash syn/flow.sh pnr $(BUILD)/syn

# Summarize the unit layouts and simulate the netlist of make synth
.PHONY: pnr-summary gate-reset gate-smoke
GATE_NETLIST := $(BUILD)/syn/jd_top/results/asap7/jd_top/base/1_2_yosys.v

pnr-summary:
	python3 syn/pnr_summary.py $(BUILD)/syn

gate-reset:
	bash syn/gate.sh reset $(GATE_NETLIST) $(BUILD)/gate/reset

gate-smoke:
	bash syn/gate.sh smoke $(GATE_NETLIST) $(BUILD)/gate/smoke

clean:
	rm -rf $(BUILD)

# Name the build of a run, for the mutant script
print-build-%:
	@echo $($*_BUILD)
