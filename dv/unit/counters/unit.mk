# Counter set unit test

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3

COUNTERS_RTL := rtl/pkg/ebc_pkg.sv rtl/common/ebc_count_cmp.sv rtl/control/ebc_counters.sv
COUNTERS_TB := dv/unit/counters/tb_counters.sv
COUNTERS_INCLUDES := rtl/include/ebc_assert.svh dv/unit/common/tb_register_table.svh
COUNTERS_DIR := $(BUILD)/counters_unit
COUNTERS_FLAGS := --binary --timing --assert -j 2 -Wall -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include -Idv/unit/common --top-module tb_counters -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 $(COV_VFLAGS)

# Build parameters and register table options of each shipped and reduced build
COUNTERS_PARAMS_default := -GConfig='"default"'
COUNTERS_TABLE_default := --streams 4 --max-log2n 13 --beams 1 --spectrometer 1
COUNTERS_PARAMS_correlator := -GBeamEnable=0 -GSpectrometerEnable=0 -GConfig='"correlator"'
COUNTERS_TABLE_correlator := --streams 4 --max-log2n 13 --beams 0 --spectrometer 0
COUNTERS_PARAMS_reduced := -GNumStreams=2 -GConfig='"reduced"'
COUNTERS_TABLE_reduced := --streams 2 --max-log2n 10 --beams 1 --spectrometer 1

$(COUNTERS_DIR)/%/Vtb_counters: $(COUNTERS_RTL) $(COUNTERS_TB) $(COUNTERS_INCLUDES)
	@mkdir -p $(COUNTERS_DIR)/$*
	$(VERILATOR) $(COUNTERS_FLAGS) $(COUNTERS_PARAMS_$*) --Mdir $(COUNTERS_DIR)/$* -o Vtb_counters \
	  $(COUNTERS_RTL) $(COUNTERS_TB) > $(COUNTERS_DIR)/$*/build.log 2>&1 || { cat $(COUNTERS_DIR)/$*/build.log; exit 1; }

$(COUNTERS_DIR)/%/regs.txt: scripts/gen_regs.py
	@mkdir -p $(COUNTERS_DIR)/$*
	$(PYTHON) scripts/gen_regs.py --tb-table $@ $(COUNTERS_TABLE_$*)

.PHONY: test-counters
test-counters:
	@rc=0; \
	for cfg in default correlator reduced; do \
	  echo "counters: building $$cfg"; \
	  if ! $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COUNTERS_DIR)/$$cfg/Vtb_counters $(COUNTERS_DIR)/$$cfg/regs.txt; then \
	    echo "TEST counters_$$cfg.build FAIL"; rc=1; continue; fi; \
	  echo "counters: running $$cfg"; \
	  $(COUNTERS_DIR)/$$cfg/Vtb_counters +regs=$(COUNTERS_DIR)/$$cfg/regs.txt +verilator+seed+11 \
	    +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DIR)/counters_$$cfg.dat > $(COUNTERS_DIR)/$$cfg/run.log 2>&1; status=$$?; \
	  cat $(COUNTERS_DIR)/$$cfg/run.log; \
	  if [ $$status -ne 0 ]; then echo "TEST counters_$$cfg.exit FAIL (the simulation stopped with an error)"; rc=1; fi; \
	  grep -q "^TEST counters_$$cfg.all PASS" $(COUNTERS_DIR)/$$cfg/run.log || { echo "TEST counters_$$cfg.result FAIL (no passing summary line)"; rc=1; }; \
	done; \
	exit $$rc

UNIT_TESTS += test-counters
