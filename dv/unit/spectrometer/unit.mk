# Spectrometer unit test

UNIT_TESTS += test-spectrometer

SPECTROMETER_BUILD := $(BUILD)/spectrometer_unit

.PHONY: test-spectrometer

$(SPECTROMETER_BUILD)/tb_spectrometer: $(SIM_DEPS) $(wildcard dv/unit/spectrometer/*.sv)
	$(call verilate,$@,tb_spectrometer,$(VFLAGS_SIM) -Idv/unit/common -f rtl/common.f \
	  rtl/ring/ebc_ring_pkg.sv -f rtl/packetizer.f \
	  -f rtl/spectrometer.f dv/unit/spectrometer/tb_spectrometer.sv)

test-spectrometer: $(SPECTROMETER_BUILD)/tb_spectrometer
	$(RUN_SIM) $< +verilator+rand+reset+2 +verilator+seed+17 $(call cov_file,spectrometer) $(CASE_PLUSARG)
