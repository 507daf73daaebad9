# Commit engine unit test

VERILATOR ?= verilator
BUILD ?= build

COMMIT_LISTS := rtl/common.f rtl/control.f rtl/model.f
COMMIT_RTL := $(addprefix -f ,$(COMMIT_LISTS))
COMMIT_DEPS := $(COMMIT_LISTS) $(wildcard rtl/include/*.svh rtl/pkg/*.sv rtl/common/*.sv \
  rtl/control/*.sv rtl/model/*.sv)
COMMIT_TB := dv/unit/commit/tb_commit.sv dv/unit/commit/tb_commit_cases.svh dv/unit/common/tb_apb.svh
COMMIT_DIR := $(BUILD)/commit_unit
COMMIT_FLAGS := --binary --timing --assert -j 2 -Wall -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include -Idv/unit/commit -Idv/unit/common --top-module tb_commit -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 $(COV_VFLAGS)

COMMIT_PARAMS_default := -GConfig='"default"'
COMMIT_PARAMS_reduced := -GNumStreams=2 -GMaxLog2N=10 -GSkewRows=256 -GBeamEnable=0 -GConfig='"reduced"'

$(COMMIT_DIR)/%/Vtb_commit: $(COMMIT_DEPS) $(COMMIT_TB)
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
	  $(COMMIT_DIR)/$$cfg/Vtb_commit +verilator+seed+11 +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DIR)/commit_$$cfg.dat \
	    || { echo "TEST commit_$$cfg.exit FAIL (the simulation stopped with an error)"; rc=1; }; \
	done; \
	exit $$rc

UNIT_TESTS += test-commit
