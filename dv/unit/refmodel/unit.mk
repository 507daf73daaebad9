# Reference model self-test

UNIT_TESTS += test-refmodel

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3
REFMODEL_BUILD := $(BUILD)/refmodel
REFMODEL_FLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style

.PHONY: test-refmodel

# Run the SV cases, then check their dumps in Python, and fail if either failed
test-refmodel:
	@mkdir -p $(REFMODEL_BUILD)
	$(VERILATOR) $(REFMODEL_FLAGS) -Idv/model rtl/pkg/ebc_pkg.sv dv/model/ebc_ref_pkg.sv \
	  dv/unit/refmodel/tb_refmodel.sv --top-module tb_refmodel -Mdir $(REFMODEL_BUILD) \
	  -o tb_refmodel
	@rm -f $(REFMODEL_BUILD)/*_cases.txt $(REFMODEL_BUILD)/tables.txt
	@$(REFMODEL_BUILD)/tb_refmodel +dump_dir=$(REFMODEL_BUILD) +verilator+seed+11; \
	  sim=$$?; \
	  $(PYTHON) dv/unit/refmodel/check_refmodel.py $(REFMODEL_BUILD); \
	  py=$$?; \
	  test $$sim -eq 0 -a $$py -eq 0
