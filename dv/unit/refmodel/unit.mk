# Reference model self-test

UNIT_TESTS += test-refmodel

REFMODEL_BUILD := $(BUILD)/refmodel

.PHONY: test-refmodel

$(REFMODEL_BUILD)/tb_refmodel: rtl/pkg/ebc_pkg.sv $(wildcard dv/model/*) dv/unit/refmodel/tb_refmodel.sv
	$(call verilate,$@,tb_refmodel,$(VFLAGS_MAIN) -Wno-lint -Wno-style -Idv/model \
	  rtl/pkg/ebc_pkg.sv dv/model/ebc_ref_pkg.sv dv/unit/refmodel/tb_refmodel.sv)

# Run the SV cases, then check their dumps in Python, and fail if either failed
test-refmodel: $(REFMODEL_BUILD)/tb_refmodel
	@rm -f $(REFMODEL_BUILD)/*_cases.txt $(REFMODEL_BUILD)/tables.txt
	@$(RUN_SIM) $< +dump_dir=$(REFMODEL_BUILD) +verilator+seed+11 $(call cov_file,refmodel); \
	  sim=$$?; \
	  $(PYTHON) dv/unit/refmodel/check_refmodel.py $(REFMODEL_BUILD); \
	  py=$$?; \
	  test $$sim -eq 0 -a $$py -eq 0
