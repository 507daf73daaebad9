# Resampler unit test

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3

RESAMPLER_OUT := $(BUILD)/resampler
RESAMPLER_LISTS := rtl/common.f rtl/resampler.f
RESAMPLER_TB := dv/unit/resampler/resampler_tb_pkg.sv dv/unit/resampler/tb_resampler.sv
RESAMPLER_SOURCES := $(addprefix -f ,$(RESAMPLER_LISTS)) $(RESAMPLER_TB)
RESAMPLER_DEPS := $(RESAMPLER_LISTS) $(RESAMPLER_TB) $(wildcard rtl/include/*.svh rtl/pkg/*.sv \
	rtl/common/*.sv rtl/resampler/*.sv)

UNIT_TESTS += test-resampler test-resampler-accuracy

.PHONY: test-resampler test-resampler-accuracy
test-resampler: $(RESAMPLER_OUT)/Vtb_resampler
	@echo "resampler: running the unit test"
	$(RESAMPLER_OUT)/Vtb_resampler +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,resampler)

# Interpolation error of the default coefficients against exact fractional delays
test-resampler-accuracy: $(RESAMPLER_OUT)/Vtb_resampler dv/unit/resampler/accuracy.py \
		dv/tests/cases/resampler_coef.memh
	@echo "resampler: running the accuracy test"
	@$(PYTHON) dv/unit/resampler/accuracy.py --sim $(RESAMPLER_OUT)/Vtb_resampler \
		--dir $(RESAMPLER_OUT)/accuracy --coef dv/tests/cases/resampler_coef.memh

$(RESAMPLER_OUT)/Vtb_resampler: $(RESAMPLER_DEPS) $(wildcard dv/unit/resampler/*.svh) lint/verilator.vlt \
		dv/unit/resampler/unit.mk
	@echo "resampler: building the unit test"
	@# Verilator takes class members for unused signals, so that warning is off here.
	@# make lint covers the RTL with every warning on.
	$(VERILATOR) --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL \
		-Irtl/include -Idv/unit/resampler --top-module tb_resampler \
		--x-assign unique --x-initial unique $(COV_VFLAGS) \
		-O3 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
		--build-jobs 2 -Mdir $(RESAMPLER_OUT) -o Vtb_resampler \
		lint/verilator.vlt $(RESAMPLER_SOURCES)
