# Channel stage unit test

UNIT_TESTS += test-channel

CHANNEL_BUILD := $(BUILD)/channel

.PHONY: test-channel

$(CHANNEL_BUILD)/tb_channel: $(SIM_DEPS) $(wildcard dv/unit/channel/*.sv)
	$(call verilate,$@,tb_channel,$(VFLAGS_SIM) -Idv/unit/common -f rtl/common.f -f rtl/channel.f \
	  dv/unit/channel/tb_channel.sv)

test-channel: $(CHANNEL_BUILD)/tb_channel
	$(RUN_SIM) $< +verilator+rand+reset+2 +verilator+seed+11 $(call cov_file,channel) $(CASE_PLUSARG)
