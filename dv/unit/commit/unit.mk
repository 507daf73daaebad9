# Commit engine unit test

UNIT_TESTS += test-commit

COMMIT_LISTS := rtl/common.f rtl/control.f rtl/model.f
COMMIT_TB := dv/unit/commit/tb_commit.sv dv/unit/commit/tb_commit_cases.svh dv/unit/common/tb_apb.svh
COMMIT_DIR := $(BUILD)/commit_unit
COMMIT_FLAGS := $(VFLAGS_MAIN) -Wall -Wno-lint -Wno-style -Irtl/include -Idv/unit/commit \
  -Idv/unit/common
COMMIT_BUILDS := default reduced correlator
COMMIT_CONFIGS ?= $(COMMIT_BUILDS)

# Parameters of each shipped build, read from its build file
COMMIT_PARAMS_default := -GConfig='"default"'
COMMIT_PARAMS_reduced := $(filter -G%,$(shell cat rtl/ebc_reduced.f)) -GConfig='"reduced"'
COMMIT_PARAMS_correlator := $(filter -G%,$(shell cat rtl/ebc_correlator.f)) -GConfig='"correlator"'

.PHONY: test-commit $(addprefix test-commit-,$(COMMIT_BUILDS))

# Rebuild when the parameters of a configuration change
$(COMMIT_DIR)/%/Vtb_commit: $(SIM_DEPS) $(COMMIT_TB) dv/unit/commit/unit.mk
	$(call verilate,$@,tb_commit,$(COMMIT_FLAGS) $(COMMIT_PARAMS_$*) \
	  $(addprefix -f ,$(COMMIT_LISTS)) dv/unit/commit/tb_commit.sv,OPT_FAST=-O1 OPT_SLOW=-O0)

test-commit: $(addprefix test-commit-,$(COMMIT_CONFIGS))

$(addprefix test-commit-,$(COMMIT_BUILDS)): test-commit-%: $(COMMIT_DIR)/%/Vtb_commit
	@echo "commit: running $*"
	@$(RUN_SIM) $< +known=dv/known_failures.txt +verilator+seed+11 +verilator+rand+reset+2 $(call cov_file,commit_$*) $(CASE_PLUSARG); \
	status=$$?; \
	[ $$status -ne 124 ] || { echo "commit: $* hit the wall-clock limit"; exit 1; }; \
	[ $$status -eq 0 ] || { echo "TEST commit_$*.exit FAIL (the simulation stopped with an error)"; exit 1; }
