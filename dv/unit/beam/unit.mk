# Beam datapath unit test

UNIT_TESTS += test-beam

BEAM_BUILD := $(BUILD)/beam_unit
BEAM_VFLAGS := $(VFLAGS_SIM)

test-beam:
	@mkdir -p $(BEAM_BUILD)
	$(VERILATOR) $(BEAM_VFLAGS) -f rtl/common.f -f rtl/rotator.f -f rtl/ring.f \
	  dv/unit/beam/tb_beam.sv --top-module tb_beam -Mdir $(BEAM_BUILD) -o tb_beam
	$(BEAM_BUILD)/tb_beam +verilator+rand+reset+2 +verilator+seed+17 $(call cov_file,beam)
