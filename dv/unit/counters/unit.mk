# Counter set unit test

UNIT_TESTS += test-counters

COUNTERS_RTL := rtl/pkg/ebc_pkg.sv rtl/common/ebc_count_cmp.sv rtl/control/ebc_counters.sv
COUNTERS_TB := dv/unit/counters/tb_counters.sv
COUNTERS_DIR := $(BUILD)/counters_unit
COUNTERS_FLAGS := $(VFLAGS_MAIN) -Wall -Wno-lint -Wno-style -Irtl/include -Idv/unit/common
COUNTERS_BUILDS := default correlator reduced
COUNTERS_CONFIGS ?= $(COUNTERS_BUILDS)

# Build parameters and register table options of each shipped and reduced build
COUNTERS_PARAMS_default := -GConfig='"default"'
COUNTERS_TABLE_default := --streams 4 --max-log2n 13 --beams 1 --spectrometer 1 --skew-rows 1024
COUNTERS_PARAMS_correlator := -GBeamEnable=0 -GSpectrometerEnable=0 -GConfig='"correlator"'
COUNTERS_TABLE_correlator := --streams 4 --max-log2n 13 --beams 0 --spectrometer 0 --skew-rows 1024
COUNTERS_PARAMS_reduced := -GNumStreams=2 -GConfig='"reduced"'
COUNTERS_TABLE_reduced := --streams 2 --max-log2n 10 --beams 1 --spectrometer 1 --skew-rows 256

.PHONY: test-counters $(addprefix test-counters-,$(COUNTERS_BUILDS))

$(COUNTERS_DIR)/%/Vtb_counters: $(SIM_DEPS) $(COUNTERS_TB)
	$(call verilate,$@,tb_counters,$(COUNTERS_FLAGS) $(COUNTERS_PARAMS_$*) $(COUNTERS_RTL) \
	  $(COUNTERS_TB),OPT_FAST=-O1 OPT_SLOW=-O0)

$(COUNTERS_DIR)/%/regs.txt: scripts/gen_regs.py
	@mkdir -p $(@D)
	$(PYTHON) scripts/gen_regs.py --tb-table $@ $(COUNTERS_TABLE_$*)

# A build of 9 streams puts the ingest counters over the link counters, so
# the counters must stop it at time 0
COUNTERS_FIT_DIR := $(COUNTERS_DIR)/fit
COUNTERS_RUNS := $(if $(filter addresses_fit,$(CASE)),addresses_fit,$(COUNTERS_CONFIGS) $(if $(CASE),,addresses_fit))

$(COUNTERS_FIT_DIR)/Vtb_counters_fit: $(SIM_DEPS) dv/unit/counters/tb_counters_fit.sv
	$(call verilate,$@,tb_counters_fit,$(VFLAGS_MAIN) -Wno-lint -Wno-style -Irtl/include -GNumStreams=9 \
	  $(COUNTERS_RTL) dv/unit/counters/tb_counters_fit.sv,OPT_FAST=-O1 OPT_SLOW=-O0)

.PHONY: test-counters-addresses_fit
test-counters-addresses_fit: $(COUNTERS_FIT_DIR)/Vtb_counters_fit
	@echo "counters: running 9 streams, which the address check must refuse"
	@if $< > $(COUNTERS_FIT_DIR)/run.log 2>&1; then \
	  cat $(COUNTERS_FIT_DIR)/run.log; echo "TEST counters_addresses_fit FAIL (9 streams accepted)"; exit 1; \
	elif grep -q 'AddressesFit' $(COUNTERS_FIT_DIR)/run.log; then \
	  echo "TEST counters_addresses_fit PASS"; \
	else \
	  cat $(COUNTERS_FIT_DIR)/run.log; echo "TEST counters_addresses_fit FAIL (stopped by another check)"; exit 1; \
	fi

test-counters: $(addprefix test-counters-,$(COUNTERS_RUNS))

# Run one build's counters against its register table
$(addprefix test-counters-,$(COUNTERS_BUILDS)): test-counters-%: $(COUNTERS_DIR)/%/Vtb_counters \
    $(COUNTERS_DIR)/%/regs.txt
	@echo "counters: running $*"
	@$(RUN_SIM) $< +regs=$(COUNTERS_DIR)/$*/regs.txt +verilator+seed+11 +verilator+rand+reset+2 \
	  $(call cov_file,counters_$*) $(CASE_PLUSARG) > $(COUNTERS_DIR)/$*/run.log 2>&1; status=$$?; \
	cat $(COUNTERS_DIR)/$*/run.log; rc=0; \
	[ $$status -ne 124 ] || { echo "counters: $* hit the wall-clock limit"; exit 1; }; \
	if [ $$status -ne 0 ]; then echo "TEST counters_$*.exit FAIL (the simulation stopped with an error)"; rc=1; fi; \
	grep -q "^TEST counters_$*.all PASS" $(COUNTERS_DIR)/$*/run.log \
	  || { echo "TEST counters_$*.result FAIL (no passing summary line)"; rc=1; }; \
	exit $$rc
