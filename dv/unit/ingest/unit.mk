# Ingest and time base tests

UNIT_TESTS += test-ingest

INGEST_BUILD := $(BUILD)/ingest
INGEST_VFLAGS := $(VFLAGS_SIM) -f rtl/common.f -f rtl/ingest.f dv/unit/ingest/tb_ingest.sv \
  dv/formal/ingest_check.sv
INGEST_TESTS := gap late_burst latency_step early_step overflow relock playout_max playout_small \
  ingest_reset core_reset held_beat first_cycle_core first_cycle_ingest far_stale relock_gap \
  stale_drain count_fifo_full count_fifo_full_drained count_fifo_full_queued

# Cases run again with the ingest clock shifted by 9 time units against the core clock
INGEST_PHASE_TESTS := relock ingest_reset core_reset held_beat first_cycle_core first_cycle_ingest
INGEST_RUNS := $(INGEST_TESTS) $(addsuffix _phase9,$(INGEST_PHASE_TESTS))

.PHONY: test-ingest $(addprefix test-ingest-,$(INGEST_RUNS))

$(INGEST_BUILD)/tb_ingest: $(SIM_DEPS) dv/unit/ingest/tb_ingest.sv dv/formal/ingest_check.sv
	$(call verilate,$@,tb_ingest,$(INGEST_VFLAGS))

test-ingest: $(addprefix test-ingest-,$(or $(subst @9,_phase9,$(CASE)),$(INGEST_RUNS)))

# Run one case from random initial state, on the seed of its place in the list
define INGEST_RULE
test-ingest-$(1): $(INGEST_BUILD)/tb_ingest
	@echo "ingest: running $(1)"
	@$(RUN_SIM) $(INGEST_BUILD)/tb_ingest +test=$(patsubst %_phase9,%,$(1)) +phase=$(if $(filter %_phase9,$(1)),9,0) \
	  +verilator+rand+reset+2 +verilator+seed+$(2) $(call cov_file,ingest_$(1)) \
	  > $(INGEST_BUILD)/$(1).log 2>&1; \
	status=$$$$?; \
	cat $(INGEST_BUILD)/$(1).log; \
	[ $$$$status -ne 124 ] || { echo "ingest: $(1) hit the wall-clock limit"; exit 1; }; \
	if [ $$$$status -ne 0 ] || ! grep -q "^TEST ingest_$(1) PASS" $(INGEST_BUILD)/$(1).log; then \
	  grep -q "^TEST ingest_$(1) " $(INGEST_BUILD)/$(1).log || echo "TEST ingest_$(1) FAIL"; \
	  exit 1; \
	fi
endef
INGEST_SEEDS :=
$(foreach run,$(INGEST_RUNS),$(eval INGEST_SEEDS += x)$(eval $(call INGEST_RULE,$(run),$(words $(INGEST_SEEDS)))))
