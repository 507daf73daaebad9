# Commit engine unit test

VERILATOR ?= verilator
BUILD ?= build

COMMIT_RTL := rtl/pkg/ebc_pkg.sv \
  rtl/common/ebc_fifo_sync.sv \
  rtl/common/ebc_count_cmp.sv \
  rtl/control/ebc_counters.sv \
  rtl/control/ebc_table_port.sv \
  rtl/control/ebc_commit.sv \
  rtl/control/ebc_stream_bank.sv \
  rtl/control/ebc_beam_bank.sv \
  rtl/control/ebc_control.sv \
  rtl/model/ebc_model_eval.sv
COMMIT_TB := dv/unit/commit/tb_commit.sv dv/unit/commit/tb_commit_cases.svh
COMMIT_DIR := $(BUILD)/commit_unit
COMMIT_FLAGS := --binary --timing --assert -j 2 -Wall -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include -Idv/unit/commit --top-module tb_commit -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

COMMIT_PARAMS_default := -GConfig='"default"'
COMMIT_PARAMS_reduced := -GNumStreams=2 -GMaxLog2N=10 -GSkewRows=256 -GBeamEnable=0 -GConfig='"reduced"'

$(COMMIT_DIR)/%/Vtb_commit: $(COMMIT_RTL) $(COMMIT_TB) rtl/include/ebc_assert.svh
	@mkdir -p $(COMMIT_DIR)/$*
	$(VERILATOR) $(COMMIT_FLAGS) $(COMMIT_PARAMS_$*) --Mdir $(COMMIT_DIR)/$* -o Vtb_commit \
	  $(COMMIT_RTL) dv/unit/commit/tb_commit.sv > $(COMMIT_DIR)/$*/build.log 2>&1 || { cat $(COMMIT_DIR)/$*/build.log; exit 1; }

.PHONY: test-commit
test-commit:
	@rc=0; \
	for cfg in default reduced; do \
	  echo "commit: building $$cfg"; \
	  if ! $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COMMIT_DIR)/$$cfg/Vtb_commit; then \
	    echo "TEST commit_$$cfg.build FAIL"; rc=1; continue; fi; \
	  echo "commit: running $$cfg"; \
	  $(COMMIT_DIR)/$$cfg/Vtb_commit +verilator+seed+11 +verilator+rand+reset+2 \
	    || { echo "TEST commit_$$cfg.exit FAIL (the simulation stopped with an error)"; rc=1; }; \
	done; \
	exit $$rc

UNIT_TESTS += test-commit
