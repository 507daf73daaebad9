# Channel stage unit test

UNIT_TESTS += test-channel

CHANNEL_BUILD := $(BUILD)/channel
CHANNEL_VFLAGS := $(VFLAGS_SIM)

test-channel:
	@mkdir -p $(CHANNEL_BUILD)
	$(VERILATOR) $(CHANNEL_VFLAGS) -f rtl/common.f -f rtl/channel.f \
	  dv/unit/channel/tb_channel.sv --top-module tb_channel -Mdir $(CHANNEL_BUILD) -o tb_channel
	$(CHANNEL_BUILD)/tb_channel +verilator+rand+reset+2 +verilator+seed+11 $(call cov_file,channel)
