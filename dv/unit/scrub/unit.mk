# Scrubber unit test

SCRUB_BUILD := $(BUILD)/scrub_unit
SCRUB_SOURCES := -f rtl/common.f dv/unit/scrub/tb_scrub_lane.sv dv/unit/scrub/tb_scrub.sv

UNIT_TESTS += test-scrub

.PHONY: test-scrub

test-scrub:
	@mkdir -p $(SCRUB_BUILD)
	@echo "scrub: building, log in $(SCRUB_BUILD)/build.log"
	@$(VERILATOR) $(VFLAGS_SIM) $(SCRUB_SOURCES) --top-module tb_scrub -Mdir $(SCRUB_BUILD) \
	  -o tb_scrub > $(SCRUB_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(SCRUB_BUILD)/build.log; echo "TEST scrub.build FAIL"; exit 1; }
	@echo "scrub: running"
	@$(SCRUB_BUILD)/tb_scrub +verilator+rand+reset+2 +verilator+seed+11 $(call cov_file,scrub) | tee $(SCRUB_BUILD)/run.log
	@grep -q "^TEST scrub PASS" $(SCRUB_BUILD)/run.log
