# Output packetizer unit test

UNIT_TESTS += test-packetizer test-packetizer-reduced

PACKETIZER_BUILD := $(BUILD)/packetizer
PACKETIZER_SOURCES := -Idv/unit/common -f rtl/common.f rtl/ring/ebc_ring_pkg.sv -f rtl/packetizer.f \
  dv/unit/packetizer/tb_packetizer.sv

# The reduced build's top parameters, with the beam bank depth P that the
# packetizer specification gives for them
PACKETIZER_REDUCED_PARAMS := $(filter -G%,$(shell cat rtl/ebc_reduced.f)) -GBurstPackets=64

.PHONY: test-packetizer test-packetizer-reduced

$(PACKETIZER_BUILD)/tb_packetizer: $(SIM_DEPS) $(wildcard dv/unit/packetizer/*.sv)
	$(call verilate,$@,tb_packetizer,$(VFLAGS_SIM) $(PACKETIZER_SOURCES))

$(PACKETIZER_BUILD)_reduced/tb_packetizer: $(SIM_DEPS) $(wildcard dv/unit/packetizer/*.sv)
	$(call verilate,$@,tb_packetizer,$(VFLAGS_SIM) $(PACKETIZER_REDUCED_PARAMS) $(PACKETIZER_SOURCES))

test-packetizer: $(PACKETIZER_BUILD)/tb_packetizer
	$(RUN_SIM) $< +known=dv/known_failures.txt +verilator+rand+reset+2 +verilator+seed+13 \
	  $(call cov_file,packetizer) $(CASE_PLUSARG)

test-packetizer-reduced: $(PACKETIZER_BUILD)_reduced/tb_packetizer
	$(RUN_SIM) $< +known=dv/known_failures.txt +verilator+rand+reset+2 +verilator+seed+13 \
	  $(call cov_file,packetizer_reduced) \
	  $(CASE_PLUSARG)
