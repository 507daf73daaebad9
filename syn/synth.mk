# Synthesis and slow-corner timing on the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
SYNTH_BUILD ?= default
SYNTH_DIR := $(abspath $(BUILD))/synth/$(SYNTH_BUILD)
SYNTH_RESULTS := $(SYNTH_DIR)/flow/results/asap7/ebc_$(SYNTH_BUILD)/base

# Run the flow with a clean environment, so that this make's variables stay out of it
SYNTH_FLOW := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(SYNTH_DIR)/tree/syn/config.mk EBC_BUILD=$(SYNTH_BUILD) \
  WORK_HOME=$(SYNTH_DIR)/flow NUM_CORES=1

.PHONY: synth

synth:
	@echo "synth: copying the $(SYNTH_BUILD) build to $(SYNTH_DIR)/tree"
	@rm -rf $(SYNTH_DIR)/tree $(SYNTH_DIR)/flow $(SYNTH_DIR)/report.txt
	@mkdir -p $(SYNTH_DIR)/tree
	@cp -r rtl syn $(SYNTH_DIR)/tree/
	@echo "synth: yosys, log in $(SYNTH_DIR)/synth.log"
	@$(SYNTH_FLOW) synth > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -30 $(SYNTH_DIR)/synth.log; echo "TEST synth_$(SYNTH_BUILD) FAIL"; exit 1; }
	@echo "synth: static timing at the slow corner, log in $(SYNTH_DIR)/sta.log"
	@EBC_BUILD=$(SYNTH_BUILD) EBC_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
	  EBC_SDC=$(SYNTH_DIR)/tree/syn/constraint.sdc EBC_REPORT=$(SYNTH_DIR)/report.txt \
	  EBC_FAILING=$(SYNTH_DIR)/failing_paths.tsv \
	  $(SYNTH_FLOW) run RUN_SCRIPT=$(SYNTH_DIR)/tree/syn/sta.tcl RUN_LOG_NAME_STEM=sta \
	  > $(SYNTH_DIR)/sta.log 2>&1 \
	  || { tail -30 $(SYNTH_DIR)/sta.log; echo "TEST synth_$(SYNTH_BUILD) FAIL"; exit 1; }
	@for section in "Cells" "Macros" "Worst setup slack" "  core" "  ingest" \
	  "Failing setup endpoints" "Ten worst setup paths"; do \
	  grep -q "^$$section" $(SYNTH_DIR)/report.txt 2>/dev/null \
	    || { echo "synth: report has no '$$section'"; echo "TEST synth_$(SYNTH_BUILD) FAIL"; exit 1; }; \
	done
	@cat $(SYNTH_DIR)/report.txt
	@echo "TEST synth_$(SYNTH_BUILD) PASS"
	@if grep -q "^Failing setup endpoints: 0," $(SYNTH_DIR)/report.txt; then \
	  echo "TEST synth_timing_$(SYNTH_BUILD) PASS"; \
	else \
	  echo "synth: failing endpoints are listed in $(SYNTH_DIR)/failing_paths.tsv"; \
	  echo "TEST synth_timing_$(SYNTH_BUILD) FAIL"; exit 1; \
	fi
