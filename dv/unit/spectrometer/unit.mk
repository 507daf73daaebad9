# Spectrometer unit test

UNIT_TESTS += test-spectrometer

SPECTROMETER_BUILD := $(BUILD)/spectrometer_unit
SPECTROMETER_VFLAGS := $(if $(VFLAGS_SIM),$(VFLAGS_SIM),--binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style)
SPECTROMETER_RTL := rtl/packetizer/ebc_packetizer_beam.sv rtl/packetizer/ebc_packetizer_beams.sv \
  rtl/packetizer/ebc_packetizer_spectrum.sv rtl/packetizer/ebc_packetizer.sv \
  rtl/spectrometer/ebc_spectrometer_stream.sv rtl/spectrometer/ebc_spectrometer.sv

.PHONY: test-spectrometer
test-spectrometer:
	@mkdir -p $(SPECTROMETER_BUILD)
	$(VERILATOR) $(SPECTROMETER_VFLAGS) -f rtl/common.f $(SPECTROMETER_RTL) \
	  dv/unit/spectrometer/tb_spectrometer.sv --top-module tb_spectrometer \
	  -Mdir $(SPECTROMETER_BUILD) -o tb_spectrometer
	$(SPECTROMETER_BUILD)/tb_spectrometer +verilator+rand+reset+2 +verilator+seed+17
