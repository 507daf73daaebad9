# Output packetizer unit test

UNIT_TESTS += test-packetizer

PACKETIZER_BUILD := $(BUILD)/packetizer
PACKETIZER_VFLAGS := $(VFLAGS_SIM)

test-packetizer:
	@mkdir -p $(PACKETIZER_BUILD)
	$(VERILATOR) $(PACKETIZER_VFLAGS) -f rtl/common.f -f rtl/packetizer.f \
	  dv/unit/packetizer/tb_packetizer.sv --top-module tb_packetizer -Mdir $(PACKETIZER_BUILD) \
	  -o tb_packetizer
	$(PACKETIZER_BUILD)/tb_packetizer +verilator+rand+reset+2 +verilator+seed+13 $(call cov_file,packetizer)
