# Beam datapath unit test

UNIT_TESTS += test-beam

BEAM_BUILD := $(BUILD)/beam_unit
BEAM_VFLAGS := $(if $(VFLAGS_SIM),$(VFLAGS_SIM),--binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style)

test-beam:
	@mkdir -p $(BEAM_BUILD)
	$(VERILATOR) $(BEAM_VFLAGS) -f rtl/common.f rtl/rotator/ebc_sincos_rom.sv \
	  rtl/ring/ebc_beam_lanes.sv rtl/ring/ebc_skew_buffer.sv rtl/ring/ebc_ring_tx.sv \
	  dv/unit/beam/tb_beam.sv --top-module tb_beam -Mdir $(BEAM_BUILD) -o tb_beam
	$(BEAM_BUILD)/tb_beam +verilator+rand+reset+2 +verilator+seed+17
