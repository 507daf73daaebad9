# Channelizer testbench: polyphase front end, FFT and channel stage against the reference

UNIT_TESTS += test-channelizer

CHAN_BUILD := $(BUILD)/channelizer
CHAN_DIR := dv/unit/channelizer
CHAN_RTL := $(addprefix -f ,rtl/common.f rtl/pfb.f rtl/fft.f rtl/channel.f)
CHAN_FLAGS := $(VFLAGS_MAIN) -Wall -Irtl/include -O2 -CFLAGS -O1 --x-assign unique --x-initial unique

CHAN_CASES_10 := exact_n1024 saturate_n1024 exact_n512_max1024 exact_n256_max1024 \
  ecc_history_n1024 ecc_delay_n1024 ecc_reorder_n1024 resize_n1024_n512 resize_n1024_n256_n1024 resize_n512_n256_n1024 \
  powerup_lines_n1024
CHAN_CASES_13 := exact_n8192 accuracy_n8192 lengths_max8192
CHAN_CASES := $(CHAN_CASES_13) $(CHAN_CASES_10)

.PHONY: test-channelizer $(addprefix test-channelizer-,$(CHAN_CASES))

$(CHAN_BUILD)/m%/Vtb_channelizer: $(SIM_DEPS) $(CHAN_DIR)/tb_channelizer.sv
	$(call verilate,$@,tb_channelizer,$(CHAN_FLAGS) -GMaxLog2N=$* $(CHAN_RTL) \
	  $(CHAN_DIR)/tb_channelizer.sv)

test-channelizer: $(addprefix test-channelizer-,$(or $(CASE),$(CHAN_CASES)))

# Run one case against the NumPy reference on the build of its largest length
$(addprefix test-channelizer-,$(CHAN_CASES_10)): test-channelizer-%: $(CHAN_BUILD)/m10/Vtb_channelizer.cov_sim
	@PYTHONDONTWRITEBYTECODE=1 $(PYTHON) $(CHAN_DIR)/chan_test.py --case $* --sim $< --dir $(CHAN_BUILD)/$*

$(addprefix test-channelizer-,$(CHAN_CASES_13)): test-channelizer-%: $(CHAN_BUILD)/m13/Vtb_channelizer.cov_sim
	@PYTHONDONTWRITEBYTECODE=1 $(PYTHON) $(CHAN_DIR)/chan_test.py --case $* --sim $< --dir $(CHAN_BUILD)/$*
