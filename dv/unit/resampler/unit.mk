# Resampler unit test

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3

RESAMPLER_OUT := $(BUILD)/resampler
RESAMPLER_SOURCES := \
	rtl/pkg/ebc_secded_pkg.sv \
	rtl/pkg/ebc_pkg.sv \
	rtl/common/ebc_secded_enc.sv \
	rtl/common/ebc_secded_dec.sv \
	rtl/common/ebc_ram_array_1p.sv \
	rtl/common/ebc_ram_1p.sv \
	rtl/common/ebc_scrub_port.sv \
	rtl/resampler/ebc_resampler_window.sv \
	rtl/resampler/ebc_resampler_coef.sv \
	rtl/resampler/ebc_resampler_mac.sv \
	rtl/resampler/ebc_resampler.sv \
	dv/unit/resampler/resampler_tb_pkg.sv \
	dv/unit/resampler/tb_resampler.sv

UNIT_TESTS += test-resampler test-resampler-accuracy

.PHONY: test-resampler test-resampler-accuracy
test-resampler: $(RESAMPLER_OUT)/Vtb_resampler
	@echo "resampler: running the unit test"
	$(RESAMPLER_OUT)/Vtb_resampler +verilator+seed+1 +verilator+rand+reset+2

# Interpolation error of the default coefficients against exact fractional delays
test-resampler-accuracy: $(RESAMPLER_OUT)/Vtb_resampler dv/unit/resampler/accuracy.py \
		dv/tests/cases/resampler_coef.memh
	@echo "resampler: running the accuracy test"
	@$(PYTHON) dv/unit/resampler/accuracy.py --sim $(RESAMPLER_OUT)/Vtb_resampler \
		--dir $(RESAMPLER_OUT)/accuracy --coef dv/tests/cases/resampler_coef.memh

$(RESAMPLER_OUT)/Vtb_resampler: $(RESAMPLER_SOURCES) $(wildcard dv/unit/resampler/*.svh) lint/verilator.vlt \
		dv/unit/resampler/unit.mk
	@echo "resampler: building the unit test"
	@# Verilator takes class members for unused signals, so that warning is off here.
	@# make lint covers the RTL with every warning on.
	$(VERILATOR) --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL \
		-Irtl/include -Idv/unit/resampler --top-module tb_resampler \
		--x-assign unique --x-initial unique \
		-O3 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
		--build-jobs 2 -Mdir $(RESAMPLER_OUT) -o Vtb_resampler \
		lint/verilator.vlt $(RESAMPLER_SOURCES)
