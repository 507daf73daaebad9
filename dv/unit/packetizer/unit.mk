# Output packetizer unit test

UNIT_TESTS += test-packetizer

PACKETIZER_BUILD := $(BUILD)/packetizer
PACKETIZER_VFLAGS := $(if $(VFLAGS_SIM),$(VFLAGS_SIM),--binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style)

test-packetizer:
	@mkdir -p $(PACKETIZER_BUILD)
	$(VERILATOR) $(PACKETIZER_VFLAGS) -f rtl/common.f rtl/packetizer/ebc_packetizer_beam.sv rtl/packetizer/ebc_packetizer_beams.sv \
	  rtl/packetizer/ebc_packetizer_spectrum.sv rtl/packetizer/ebc_packetizer.sv \
	  dv/unit/packetizer/tb_packetizer.sv --top-module tb_packetizer -Mdir $(PACKETIZER_BUILD) \
	  -o tb_packetizer
	$(PACKETIZER_BUILD)/tb_packetizer +verilator+rand+reset+2 +verilator+seed+13
