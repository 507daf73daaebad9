# Shared wrapper tests

UNIT_TESTS += test-common

COMMON_BUILD := $(BUILD)/common

test-common:
	@mkdir -p $(COMMON_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) -f rtl/common.f dv/unit/common/tb_common.sv \
	  --top-module tb_common -Mdir $(COMMON_BUILD) -o tb_common
	$(COMMON_BUILD)/tb_common +verilator+rand+reset+2 +verilator+seed+7
