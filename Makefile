# Eburonia-BC build and test

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3
OBJCACHE ?= $(shell command -v ccache)
# Let ccache take the compiles that use Verilator's precompiled header, which
# it otherwise passes to the compiler uncached, so that a mutant copy finds
# every file its fault leaves unchanged
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
BUILD ?= build
JOBS ?= 2
MUTANT_JOBS ?= 3
# Make jobs of a copy that builds a top-level simulator, and the time (seconds
# since the epoch) after which make mutants starts no row and stops its runs
MUTANT_TOP_JOBS ?= 2
MUTANT_DEADLINE ?=

# Coverage flags and targets come first, because the simulator builds use them
-include dv/coverage/coverage.mk

VFLAGS_MAIN := --cc --exe --main --timing --assert -Wno-fatal
VFLAGS_SIM := $(VFLAGS_MAIN) -Wno-lint -Wno-style --x-assign unique --x-initial unique
VFLAGS_LINT := --lint-only -Wall lint/verilator.vlt

SHIPPED_BUILDS := default correlator
ALL_BUILDS := default correlator reduced

RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.svh')
SIM_DEPS := $(RTL_SOURCES) $(wildcard rtl/*.f) $(wildcard dv/unit/common/*.svh) dv/coverage/testbench.vlt

UNIT_TESTS :=

# Run only the named case of a unit test when CASE is given. A unit test
# whose cases are make targets of their own runs that target instead.
CASE ?=
CASE_PLUSARG = $(if $(CASE),+case=$(CASE))

# Stop any simulation that runs past the wall-clock limit of a test
SIM_LIMIT ?= 1800
RUN_SIM = timeout $(SIM_LIMIT)

# Every simulation run leaves its coverage data in COV_DATA, one file a run,
# whether or not its build counts coverage
COV_DATA := $(BUILD)/cov
cov_file = +verilator+coverage+file+$(COV_DATA)/$(1).dat

# Verilator creates only the last level of -Mdir
$(shell mkdir -p $(BUILD) $(COV_DATA))

# Verilate a simulator, then compile its C++ through this make, so that the
# compile jobs take this make's job slots instead of adding their own.
# Arguments: simulator path, top module, Verilator flags and sources, and the
# make variables of the C++ compile. The processor time of each step, from
# the shell's times, goes to the end of the log.
define verilate
$(call verilate_step,$(1),$(2),$(3))
$(call compile_step,$(1),$(2),$(4))
endef

# Verilate only. Arguments: simulator path, top module, flags and sources.
define verilate_step
	@mkdir -p $(dir $(1))
	@echo "build: $(1), log in $(1).log"
	@$(VERILATOR) $(3) $(COV_VFLAGS) --top-module $(2) -Mdir $(dir $(1))obj \
	  -o ../$(notdir $(1)) > $(1).log 2>&1 \
	  || { tail -n 30 $(1).log; echo "build: $(1) failed"; exit 1; }; \
	times > $(1).times
endef

# Compile the C++ of a verilated simulator, with its small files grouped
# into larger units (scripts/group_cpp.py). Arguments: simulator path, top
# module, and the make variables of the compile.
define compile_step
	+@groups=$$($(PYTHON) scripts/group_cpp.py $(dir $(1))obj V$(2)) \
	  || { echo "build: $(1) failed to group its C++ files"; exit 1; }; \
	eval "$(MAKE) --no-print-directory -C $(dir $(1))obj -f V$(2).mk OBJCACHE=$(OBJCACHE) $(3) $$groups" \
	  >> $(1).log 2>&1 \
	  || { grep -m 20 -E 'error|Error' $(1).log; echo "build: $(1) failed"; exit 1; }; \
	times >> $(1).times; \
	awk 'function seconds(text, parts) { split(text, parts, "m"); return 60 * parts[1] + parts[2] } \
	  FNR % 2 == 0 { step[FNR / 2] = seconds($$1) + seconds($$2) } \
	  END { printf "build: %s took %.0f s of processor time in Verilator and %.0f s in the C++ compile\n", \
	    "$(1)", step[1], step[2] }' $(1).times | tee -a $(1).log
endef

# Wrap a simulator that a script starts, so that each run writes its own coverage file
%.cov_sim: %
	@printf '#!/bin/sh\nexec timeout %s %s "$$@" +verilator+coverage+file+"$$(mktemp -u %s/%s_XXXXXX.dat)"\n' \
	  $(SIM_LIMIT) $(abspath $<) $(abspath $(COV_DATA)) $(notdir $<) > $@
	@chmod +x $@

.PHONY: all lint lint-verilator lint-slang lint-format test elab mutants mutants-cases clean \
  $(addprefix lint-verilator-,$(ALL_BUILDS)) $(addprefix lint-slang-,$(ALL_BUILDS)) \
  $(addprefix elab-,$(ALL_BUILDS))

all: lint test elab

# Keep the simulators that the coverage wrappers are made from
.SECONDARY:

include $(sort $(wildcard dv/unit/*/unit.mk))
include dv/tb/tb.mk
-include dv/mutants/mutants.mk
-include dv/murphi/model.mk
-include syn/synth.mk
-include dv/formal/formal.mk

lint: lint-verilator lint-slang lint-format

# Run Verilator -Wall and slang on every build, one target per build for make -j
lint-verilator: $(addprefix lint-verilator-,$(ALL_BUILDS))
lint-slang: $(addprefix lint-slang-,$(ALL_BUILDS))

$(addprefix lint-verilator-,$(ALL_BUILDS)): lint-verilator-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) $(VFLAGS_LINT) -f rtl/ebc_$*.f --top-module ebc_top \
	  && echo "TEST lint_verilator_$* PASS" \
	  || { echo "TEST lint_verilator_$* FAIL"; exit 1; }

$(addprefix lint-slang-,$(ALL_BUILDS)): lint-slang-%:
	@echo "lint: slang $*"
	@$(SLANG) -f rtl/ebc_$*.f --top ebc_top -Werror --error-limit=20 \
	  && echo "TEST lint_slang_$* PASS" \
	  || { echo "TEST lint_slang_$* FAIL"; exit 1; }

# Check Verible formatting
lint-format:
	@echo "lint: verible format of $(words $(RTL_SOURCES)) files"
	@status=0; for file in $(RTL_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify $$file >/dev/null 2>&1 || { echo "lint: $$file needs formatting"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "TEST lint_format PASS"; else echo "TEST lint_format FAIL"; exit 1; fi

test: $(TOP_TESTS) $(UNIT_TESTS)

# Elaborate every build in Yosys, one target per build for make -j
elab: $(addprefix elab-,$(ALL_BUILDS))

$(addprefix elab-,$(ALL_BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys $*"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -D SYNTHESIS --unroll-limit=100000 -f rtl/ebc_$*.f --top ebc_top; tcl syn/elab.tcl" \
	  && echo "TEST elab_$* PASS" \
	  || { echo "TEST elab_$* FAIL"; tail -20 $(BUILD)/elab/$*.log; exit 1; }

# Run the deliberate test bugs of dv/mutants on copies of the tree, and the
# short equivalence proofs of the survivors beside them
mutants:
	@$(PYTHON) dv/mutants/eqy/run_eqy.py --build $(BUILD) --jobs 1 --parallel 2 \
	  --time-limit $(EQY_TIME_LIMIT) $(addprefix --control ,$(EQY_CI_CONTROLS)) $(EQY_CI) & proofs=$$!; \
	status=0; $(PYTHON) scripts/mutant_run.py $(MUTANT_JOBS) --top-jobs $(MUTANT_TOP_JOBS) \
	  $(if $(MUTANT_DEADLINE),--deadline $(MUTANT_DEADLINE)) || status=1; \
	wait $$proofs || status=1; \
	exit $$status

# Check that every named case of dv/mutants/cases.tsv passes on the unchanged tree
mutants-cases:
	@$(PYTHON) scripts/mutant_run.py $(MUTANT_JOBS) --product

clean:
	rm -rf $(BUILD)
