# Scrubber unit test

UNIT_TESTS += test-scrub

SCRUB_BUILD := $(BUILD)/scrub_unit

.PHONY: test-scrub

$(SCRUB_BUILD)/tb_scrub: $(SIM_DEPS) $(wildcard dv/unit/scrub/*.sv)
	$(call verilate,$@,tb_scrub,$(VFLAGS_SIM) -f rtl/common.f dv/unit/scrub/tb_scrub_lane.sv \
	  dv/unit/scrub/tb_scrub.sv)

test-scrub: $(SCRUB_BUILD)/tb_scrub
	@echo "scrub: running"
	@$(RUN_SIM) $< +verilator+rand+reset+2 +verilator+seed+11 $(call cov_file,scrub) > $(SCRUB_BUILD)/run.log 2>&1; \
	  status=$$?; cat $(SCRUB_BUILD)/run.log; \
	  [ $$status -eq 0 ] && grep -q "^TEST scrub PASS" $(SCRUB_BUILD)/run.log
