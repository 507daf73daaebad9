# Shared wrapper tests

UNIT_TESTS += test-common

COMMON_BUILD := $(BUILD)/common

test-common:
	@mkdir -p $(COMMON_BUILD) $(COMMON_BUILD)/tiles
	$(VERILATOR) $(VFLAGS_SIM) -f rtl/common.f dv/unit/common/tb_common.sv \
	  --top-module tb_common -Mdir $(COMMON_BUILD) -o tb_common
	$(COMMON_BUILD)/tb_common +verilator+rand+reset+2 +verilator+seed+7 $(call cov_file,common)
	$(VERILATOR) $(VFLAGS_SIM) -f rtl/common.f $(sort $(wildcard dv/unit/common/macros/*.sv)) \
	  dv/unit/common/tb_ram_tiles_case.sv dv/unit/common/tb_ram_tiles.sv \
	  --top-module tb_ram_tiles -Mdir $(COMMON_BUILD)/tiles -o tb_ram_tiles
	$(COMMON_BUILD)/tiles/tb_ram_tiles +verilator+rand+reset+2 +verilator+seed+7 $(call cov_file,common_tiles)
