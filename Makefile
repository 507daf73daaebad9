# Eburonia-BC build and test

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3
BUILD ?= build
JOBS ?= 2
MUTANT_JOBS ?= 3

VFLAGS_SIM := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique
VFLAGS_LINT := --lint-only -Wall lint/verilator.vlt

SHIPPED_BUILDS := default correlator
ALL_BUILDS := default correlator reduced

RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.svh')

UNIT_TESTS :=

# Verilator creates only the last level of -Mdir
$(shell mkdir -p $(BUILD))

.PHONY: all lint lint-verilator lint-slang lint-format test elab mutants clean

all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/tb.mk
-include dv/mutants/mutants.mk

lint: lint-verilator lint-slang lint-format

# Run Verilator -Wall on every build
lint-verilator:
	@for build in $(ALL_BUILDS); do \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR) $(VFLAGS_LINT) -f rtl/ebc_$$build.f --top-module ebc_top \
	    && echo "TEST lint_verilator_$$build PASS" \
	    || { echo "TEST lint_verilator_$$build FAIL"; exit 1; }; \
	done

# Run slang on every build
lint-slang:
	@for build in $(ALL_BUILDS); do \
	  echo "lint: slang $$build"; \
	  $(SLANG) -f rtl/ebc_$$build.f --top ebc_top -Werror \
	    --error-limit=20 \
	    && echo "TEST lint_slang_$$build PASS" \
	    || { echo "TEST lint_slang_$$build FAIL"; exit 1; }; \
	done

# Check Verible formatting
lint-format:
	@echo "lint: verible format of $(words $(RTL_SOURCES)) files"
	@status=0; for file in $(RTL_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify $$file >/dev/null 2>&1 || { echo "lint: $$file needs formatting"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "TEST lint_format PASS"; else echo "TEST lint_format FAIL"; exit 1; fi

test: $(UNIT_TESTS) $(TOP_TESTS)

# Elaborate every shipped build in Yosys
elab:
	@mkdir -p $(BUILD)/elab
	@for build in $(ALL_BUILDS); do \
	  echo "elab: yosys $$build"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$build.log -p "read_slang -D SYNTHESIS --unroll-limit=100000 -f rtl/ebc_$$build.f --top ebc_top; tcl syn/elab.tcl" \
	    && echo "TEST elab_$$build PASS" \
	    || { echo "TEST elab_$$build FAIL"; tail -20 $(BUILD)/elab/$$build.log; exit 1; }; \
	done

# Run the deliberate test bugs of dv/mutants/table.tsv on copies of the tree
mutants:
	@$(PYTHON) scripts/mutant_run.py $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
