# Shared wrapper tests

UNIT_TESTS += test-common

COMMON_BUILD := $(BUILD)/common

.PHONY: test-common test-common-wrappers test-common-macros test-common-tiles

$(COMMON_BUILD)/tb_common: $(SIM_DEPS) dv/unit/common/tb_common.sv
	$(call verilate,$@,tb_common,$(VFLAGS_SIM) -f rtl/common.f dv/unit/common/tb_common.sv)

# Run the wrappers again on the macro models that the flow maps them to
$(COMMON_BUILD)/macros/tb_common: $(SIM_DEPS) dv/unit/common/tb_common.sv $(wildcard dv/unit/common/macros/*.sv)
	$(call verilate,$@,tb_common,$(VFLAGS_SIM) +define+EBC_MACROS -f rtl/common.f \
	  $(sort $(wildcard dv/unit/common/macros/*.sv)) dv/unit/common/tb_common.sv)

$(COMMON_BUILD)/tiles/tb_ram_tiles: $(SIM_DEPS) $(wildcard dv/unit/common/*.sv dv/unit/common/macros/*.sv)
	$(call verilate,$@,tb_ram_tiles,$(VFLAGS_SIM) -f rtl/common.f \
	  $(sort $(wildcard dv/unit/common/macros/*.sv)) dv/unit/common/tb_ram_tiles_case.sv \
	  dv/unit/common/tb_ram_tiles.sv)

test-common: test-common-wrappers test-common-macros test-common-tiles

test-common-wrappers: $(COMMON_BUILD)/tb_common
	$(RUN_SIM) $< +verilator+rand+reset+2 +verilator+seed+7 $(call cov_file,common)

test-common-macros: $(COMMON_BUILD)/macros/tb_common
	$(RUN_SIM) $< +verilator+rand+reset+2 +verilator+seed+7 $(call cov_file,common_macros)

test-common-tiles: $(COMMON_BUILD)/tiles/tb_ram_tiles
	$(RUN_SIM) $< +verilator+rand+reset+2 +verilator+seed+7 $(call cov_file,common_tiles)
