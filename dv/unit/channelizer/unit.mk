# Channelizer testbench: polyphase front end, FFT and channel stage against the reference

UNIT_TESTS += test-channelizer

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3

CHAN_BUILD := $(BUILD)/channelizer
CHAN_DIR := dv/unit/channelizer
CHAN_LISTS := rtl/common.f rtl/pfb.f rtl/fft.f rtl/channel.f
CHAN_RTL := $(addprefix -f ,$(CHAN_LISTS))
CHAN_DEPS := $(CHAN_LISTS) $(wildcard rtl/include/*.svh rtl/pkg/*.sv rtl/common/*.sv rtl/pfb/*.sv \
  rtl/fft/*.sv rtl/channel/*.sv)
CHAN_FLAGS := --binary --timing --assert -j $(or $(JOBS),2) -Wall -Wno-fatal -Irtl/include -O2 \
  -CFLAGS -O1 --x-assign unique --x-initial unique $(COV_VFLAGS)

CHAN_CASES_10 := exact_n1024 saturate_n1024 exact_n512_max1024 exact_n256_max1024 \
  ecc_history_n1024 resize_n1024_n512 resize_n1024_n256_n1024 resize_n512_n256_n1024
CHAN_CASES_13 := exact_n8192 accuracy_n8192 lengths_max8192

$(CHAN_BUILD)/m%/Vtb_channelizer: $(CHAN_DEPS) $(CHAN_DIR)/tb_channelizer.sv
	@mkdir -p $(CHAN_BUILD)/m$*
	$(VERILATOR) $(CHAN_FLAGS) -GMaxLog2N=$* $(CHAN_RTL) $(CHAN_DIR)/tb_channelizer.sv \
	  --top-module tb_channelizer -Mdir $(CHAN_BUILD)/m$* -o Vtb_channelizer > $(CHAN_BUILD)/m$*.log 2>&1 \
	  || (cat $(CHAN_BUILD)/m$*.log; exit 1)

test-channelizer: $(CHAN_BUILD)/m10/Vtb_channelizer $(CHAN_BUILD)/m13/Vtb_channelizer
	@status=0; \
	for case in $(CHAN_CASES_10); do \
	  PYTHONDONTWRITEBYTECODE=1 $(PYTHON) $(CHAN_DIR)/chan_test.py --case $$case --sim $(CHAN_BUILD)/m10/Vtb_channelizer \
	    --dir $(CHAN_BUILD)/$$case || status=1; \
	done; \
	for case in $(CHAN_CASES_13); do \
	  PYTHONDONTWRITEBYTECODE=1 $(PYTHON) $(CHAN_DIR)/chan_test.py --case $$case --sim $(CHAN_BUILD)/m13/Vtb_channelizer \
	    --dir $(CHAN_BUILD)/$$case || status=1; \
	done; \
	exit $$status

.PHONY: test-channelizer
