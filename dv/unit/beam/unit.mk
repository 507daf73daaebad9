# Beam datapath unit test

UNIT_TESTS += test-beam

BEAM_BUILD := $(BUILD)/beam_unit

.PHONY: test-beam

$(BEAM_BUILD)/tb_beam: $(SIM_DEPS) $(wildcard dv/unit/beam/*.sv)
	$(call verilate,$@,tb_beam,$(VFLAGS_SIM) -Idv/unit/common -f rtl/common.f -f rtl/rotator.f -f rtl/ring.f \
	  dv/unit/beam/tb_beam.sv)

test-beam: $(BEAM_BUILD)/tb_beam
	$(RUN_SIM) $< +verilator+rand+reset+2 +verilator+seed+17 $(call cov_file,beam) $(CASE_PLUSARG)
