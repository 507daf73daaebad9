# Shared wrapper tests

UNIT_TESTS += test-common

COMMON_BUILD := $(BUILD)/common

test-common:
	@mkdir -p $(COMMON_BUILD) $(COMMON_BUILD)/tiles $(COMMON_BUILD)/macros
	$(VERILATOR) $(VFLAGS_SIM) -f rtl/common.f dv/unit/common/tb_common.sv \
	  --top-module tb_common -Mdir $(COMMON_BUILD) -o tb_common
	$(COMMON_BUILD)/tb_common +verilator+rand+reset+2 +verilator+seed+7
	$(VERILATOR) $(VFLAGS_SIM) +define+EBC_MACROS -f rtl/common.f \
	  $(sort $(wildcard dv/unit/common/macros/*.sv)) dv/unit/common/tb_common.sv \
	  --top-module tb_common -Mdir $(COMMON_BUILD)/macros -o tb_common
	$(COMMON_BUILD)/macros/tb_common +verilator+rand+reset+2 +verilator+seed+7
	$(VERILATOR) $(VFLAGS_SIM) -f rtl/common.f $(sort $(wildcard dv/unit/common/macros/*.sv)) \
	  dv/unit/common/tb_ram_tiles_case.sv dv/unit/common/tb_ram_tiles.sv \
	  --top-module tb_ram_tiles -Mdir $(COMMON_BUILD)/tiles -o tb_ram_tiles
	$(COMMON_BUILD)/tiles/tb_ram_tiles +verilator+rand+reset+2 +verilator+seed+7
