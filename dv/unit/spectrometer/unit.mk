# Spectrometer unit test

UNIT_TESTS += test-spectrometer

SPECTROMETER_BUILD := $(BUILD)/spectrometer_unit
SPECTROMETER_VFLAGS := $(VFLAGS_SIM)
SPECTROMETER_RTL := -f rtl/common.f -f rtl/packetizer.f -f rtl/spectrometer.f

.PHONY: test-spectrometer
test-spectrometer:
	@mkdir -p $(SPECTROMETER_BUILD)
	$(VERILATOR) $(SPECTROMETER_VFLAGS) $(SPECTROMETER_RTL) \
	  dv/unit/spectrometer/tb_spectrometer.sv --top-module tb_spectrometer \
	  -Mdir $(SPECTROMETER_BUILD) -o tb_spectrometer
	$(SPECTROMETER_BUILD)/tb_spectrometer +verilator+rand+reset+2 +verilator+seed+17 $(call cov_file,spectrometer)
