# Phase rotator unit test

UNIT_TESTS += test-rotator

ROTATOR_BUILD := $(BUILD)/rotator

.PHONY: test-rotator

$(ROTATOR_BUILD)/tb_rotator: $(SIM_DEPS) dv/unit/rotator/tb_rotator.sv
	$(call verilate,$@,tb_rotator,$(VFLAGS_MAIN) -Wno-lint -Wno-style -Irtl/include \
	  -f rtl/common.f -f rtl/rotator.f dv/unit/rotator/tb_rotator.sv)

# Compare three cases bit for bit with the Python model and measure the spurs
test-rotator: $(ROTATOR_BUILD)/tb_rotator.cov_sim
	$(PYTHON) dv/unit/rotator/rotator_ref.py $< $(ROTATOR_BUILD) $(if $(CASE),--case $(CASE))
