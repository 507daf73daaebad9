# Resampler unit test

RESAMPLER_OUT := $(BUILD)/resampler
RESAMPLER_TB := dv/unit/resampler/resampler_tb_pkg.sv dv/unit/resampler/tb_resampler.sv

UNIT_TESTS += test-resampler test-resampler-accuracy

.PHONY: test-resampler test-resampler-accuracy
test-resampler: $(RESAMPLER_OUT)/Vtb_resampler
	@echo "resampler: running the unit test"
	$(RUN_SIM) $< +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,resampler) $(CASE_PLUSARG)

# Interpolation error of the default coefficients against exact fractional delays
test-resampler-accuracy: $(RESAMPLER_OUT)/Vtb_resampler.cov_sim dv/unit/resampler/accuracy.py \
		dv/tests/cases/resampler_coef.memh
	@echo "resampler: running the accuracy test"
	@$(PYTHON) dv/unit/resampler/accuracy.py --sim $< --dir $(RESAMPLER_OUT)/accuracy \
		--coef dv/tests/cases/resampler_coef.memh

# Compile at -O1, because -O2 took GCC over seven minutes on one file
RESAMPLER_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0

# Verilator takes class members for unused signals, so that warning is off
# here. make lint covers the RTL with every warning on.
$(RESAMPLER_OUT)/Vtb_resampler: $(SIM_DEPS) $(RESAMPLER_TB) $(wildcard dv/unit/resampler/*.svh) \
		lint/verilator.vlt
	$(call verilate,$@,tb_resampler,--cc --exe --main --timing --assert -Wall -Wno-UNUSEDSIGNAL \
	  -Irtl/include -Idv/unit/resampler -Idv/unit/common --x-assign unique --x-initial unique -O3 \
	  lint/verilator.vlt -f rtl/common.f -f rtl/resampler.f $(RESAMPLER_TB),$(RESAMPLER_OPT))
