# Output packetizer unit test

UNIT_TESTS += test-packetizer

PACKETIZER_BUILD := $(BUILD)/packetizer

.PHONY: test-packetizer

$(PACKETIZER_BUILD)/tb_packetizer: $(SIM_DEPS) $(wildcard dv/unit/packetizer/*.sv)
	$(call verilate,$@,tb_packetizer,$(VFLAGS_SIM) -Idv/unit/common -f rtl/common.f \
	  rtl/ring/ebc_ring_pkg.sv -f rtl/packetizer.f \
	  dv/unit/packetizer/tb_packetizer.sv)

test-packetizer: $(PACKETIZER_BUILD)/tb_packetizer
	$(RUN_SIM) $< +verilator+rand+reset+2 +verilator+seed+13 $(call cov_file,packetizer) $(CASE_PLUSARG)
