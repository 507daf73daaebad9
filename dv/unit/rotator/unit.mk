# Phase rotator unit test

UNIT_TESTS += test-rotator

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3
ROTATOR_BUILD := $(BUILD)/rotator
ROTATOR_FLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include --top-module tb_rotator $(COV_VFLAGS)
ROTATOR_SOURCES := -f rtl/common.f -f rtl/rotator.f dv/unit/rotator/tb_rotator.sv

.PHONY: test-rotator

# Compare three cases bit for bit with the Python model and measure the spurs
test-rotator:
	@mkdir -p $(ROTATOR_BUILD)
	$(VERILATOR) $(ROTATOR_FLAGS) $(ROTATOR_SOURCES) -Mdir $(ROTATOR_BUILD)/obj -o tb_rotator
	$(PYTHON) dv/unit/rotator/rotator_ref.py $(ROTATOR_BUILD)/obj/tb_rotator $(ROTATOR_BUILD)
