# Eburonia-BC build and test

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3
BUILD ?= build
JOBS ?= 2
MUTANT_JOBS ?= 3

-include dv/coverage/coverage.mk

VFLAGS_SIM := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique $(COV_VFLAGS)
VFLAGS_LINT := --lint-only -Wall lint/verilator.vlt

SHIPPED_BUILDS := default correlator
ALL_BUILDS := default correlator reduced

RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.svh')

UNIT_TESTS :=

# Verilator creates only the last level of -Mdir
$(shell mkdir -p $(BUILD))

.PHONY: all lint lint-verilator lint-slang lint-format test elab mutants clean \
  $(addprefix lint-verilator-,$(ALL_BUILDS)) $(addprefix lint-slang-,$(ALL_BUILDS)) \
  $(addprefix elab-,$(ALL_BUILDS))

all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/tb.mk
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

test: $(UNIT_TESTS) $(TOP_TESTS)

# Elaborate every build in Yosys, one target per build for make -j
elab: $(addprefix elab-,$(ALL_BUILDS))

$(addprefix elab-,$(ALL_BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys $*"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -D SYNTHESIS --unroll-limit=100000 -f rtl/ebc_$*.f --top ebc_top; tcl syn/elab.tcl" \
	  && echo "TEST elab_$* PASS" \
	  || { echo "TEST elab_$* FAIL"; tail -20 $(BUILD)/elab/$*.log; exit 1; }

# Run the deliberate test bugs of dv/mutants/table.tsv on copies of the tree
mutants:
	@$(PYTHON) scripts/mutant_run.py $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
