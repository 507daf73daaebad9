# Control block unit test

UNIT_TESTS += test-control

CONTROL_RTL := rtl/pkg/ebc_pkg.sv \
  rtl/common/ebc_fifo_sync.sv \
  rtl/common/ebc_count_cmp.sv \
  rtl/common/ebc_ecc_merge.sv \
  rtl/control/ebc_counters.sv \
  rtl/control/ebc_table_port.sv \
  rtl/control/ebc_commit.sv \
  rtl/control/ebc_stream_bank.sv \
  rtl/control/ebc_beam_bank.sv \
  rtl/control/ebc_control_regs.sv \
  rtl/control/ebc_control_table.sv \
  rtl/control/ebc_control.sv
CONTROL_TB := dv/unit/control/tb_control.sv
CONTROL_TB_INCLUDES := dv/unit/control/tb_control_races.svh
CONTROL_DIR := $(BUILD)/control
CONTROL_FLAGS := $(VFLAGS_MAIN) -Wall -Wno-lint -Wno-style -Irtl/include -Idv/unit/common \
  -Idv/unit/control
CONTROL_BUILDS := default reduced correlator
CONTROL_CONFIGS ?= $(CONTROL_BUILDS)

# Build parameters and register table options of each shipped build. The
# reduced and correlator parameters are read from their build files, and the
# reset_values case checks CONFIG against each table.
CONTROL_PARAMS_default := -GConfig='"default"'
CONTROL_TABLE_default := --streams 4 --max-log2n 13 --beams 1 --spectrometer 1 --skew-rows 1024
CONTROL_PARAMS_reduced := $(filter -G%,$(shell cat rtl/ebc_reduced.f)) -GConfig='"reduced"'
CONTROL_TABLE_reduced := --streams 2 --max-log2n 10 --beams 1 --spectrometer 1 --skew-rows 256
CONTROL_PARAMS_correlator := $(filter -G%,$(shell cat rtl/ebc_correlator.f)) -GConfig='"correlator"'
CONTROL_TABLE_correlator := --streams 4 --max-log2n 13 --beams 0 --spectrometer 0 --skew-rows 1024

.PHONY: test-control test-control-regs $(addprefix test-control-,$(CONTROL_BUILDS))

# Rebuild when the parameters of a configuration change
$(CONTROL_DIR)/%/Vtb_control: $(SIM_DEPS) $(CONTROL_TB) $(CONTROL_TB_INCLUDES) dv/unit/control/unit.mk
	$(call verilate,$@,tb_control,$(CONTROL_FLAGS) $(CONTROL_PARAMS_$*) $(CONTROL_RTL) \
	  $(CONTROL_TB),OPT_FAST=-O0 OPT_SLOW=-O0)

$(CONTROL_DIR)/%/regs.txt: scripts/gen_regs.py dv/unit/control/unit.mk
	@mkdir -p $(@D)
	$(PYTHON) scripts/gen_regs.py --tb-table $@ $(CONTROL_TABLE_$*)

test-control: test-control-regs $(addprefix test-control-,$(CONTROL_CONFIGS))

# Check that the committed register files match their generator
test-control-regs:
	@echo "control: checking the generated register files"
	@if $(PYTHON) scripts/gen_regs.py --check; then echo "TEST control.regs_generated PASS"; \
	else echo "TEST control.regs_generated FAIL"; exit 1; fi

# Every build also reads the default build's table, which holds every register
$(addprefix test-control-,$(CONTROL_BUILDS)): test-control-%: $(CONTROL_DIR)/%/Vtb_control \
    $(CONTROL_DIR)/%/regs.txt $(CONTROL_DIR)/default/regs.txt
	@echo "control: running $*"
	@$(RUN_SIM) $< +regs=$(CONTROL_DIR)/$*/regs.txt +full_regs=$(CONTROL_DIR)/default/regs.txt \
	  +known=dv/known_failures.txt \
	  +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call cov_file,control_$*) $(CASE_PLUSARG); \
	status=$$?; \
	[ $$status -ne 124 ] || { echo "control: $* hit the wall-clock limit"; exit 1; }; \
	[ $$status -eq 0 ] || { echo "TEST control_$*.exit FAIL (the simulation stopped with an error)"; exit 1; }
