# Control block unit test

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3

CONTROL_RTL := rtl/pkg/ebc_pkg.sv \
  rtl/common/ebc_fifo_sync.sv \
  rtl/common/ebc_count_cmp.sv \
  rtl/common/ebc_ecc_merge.sv \
  rtl/control/ebc_counters.sv \
  rtl/control/ebc_table_port.sv \
  rtl/control/ebc_commit.sv \
  rtl/control/ebc_stream_bank.sv \
  rtl/control/ebc_beam_bank.sv \
  rtl/control/ebc_control.sv
CONTROL_TB := dv/unit/control/tb_control.sv
CONTROL_INCLUDES := rtl/include/ebc_assert.svh dv/unit/common/tb_register_table.svh \
  dv/unit/common/tb_apb.svh
CONTROL_DIR := $(BUILD)/control
CONTROL_FLAGS := --binary --timing --assert -j 2 -Wall -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include -Idv/unit/common --top-module tb_control -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 $(COV_VFLAGS)

# Build parameters and register table options of each configuration
CONTROL_PARAMS_default := -GConfig='"default"'
CONTROL_TABLE_default := --streams 4 --max-log2n 13 --beams 1 --spectrometer 1
CONTROL_PARAMS_reduced := -GNumStreams=2 -GMaxLog2N=10 -GSkewRows=256 -GBeamEnable=0 -GSpectrometerEnable=0 -GConfig='"reduced"'
CONTROL_TABLE_reduced := --streams 2 --max-log2n 10 --beams 0 --spectrometer 0

$(CONTROL_DIR)/%/Vtb_control: $(CONTROL_RTL) $(CONTROL_TB) $(CONTROL_INCLUDES)
	@mkdir -p $(CONTROL_DIR)/$*
	$(VERILATOR) $(CONTROL_FLAGS) $(CONTROL_PARAMS_$*) --Mdir $(CONTROL_DIR)/$* -o Vtb_control \
	  $(CONTROL_RTL) $(CONTROL_TB) > $(CONTROL_DIR)/$*/build.log 2>&1 || { cat $(CONTROL_DIR)/$*/build.log; exit 1; }

$(CONTROL_DIR)/%/regs.txt: scripts/gen_regs.py
	@mkdir -p $(CONTROL_DIR)/$*
	$(PYTHON) scripts/gen_regs.py --tb-table $@ $(CONTROL_TABLE_$*)

.PHONY: test-control
test-control:
	@rc=0; \
	echo "control: checking the generated register files"; \
	if $(PYTHON) scripts/gen_regs.py --check; then echo "TEST control.regs_generated PASS"; \
	else echo "TEST control.regs_generated FAIL"; rc=1; fi; \
	for cfg in default reduced; do \
	  echo "control: building $$cfg"; \
	  if ! $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(CONTROL_DIR)/$$cfg/Vtb_control $(CONTROL_DIR)/$$cfg/regs.txt; then \
	    echo "TEST control_$$cfg.build FAIL"; rc=1; continue; fi; \
	  echo "control: running $$cfg"; \
	  $(CONTROL_DIR)/$$cfg/Vtb_control +regs=$(CONTROL_DIR)/$$cfg/regs.txt +verilator+seed+7 \
	    +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DIR)/control_$$cfg.dat || { echo "TEST control_$$cfg.exit FAIL (the simulation stopped with an error)"; rc=1; }; \
	done; \
	exit $$rc

UNIT_TESTS += test-control
