# Ingest and time base tests

UNIT_TESTS += test-ingest

INGEST_BUILD := $(or $(BUILD),build)/ingest
INGEST_VERILATOR := $(or $(VERILATOR),verilator)
INGEST_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique $(COV_VFLAGS)
INGEST_SOURCES := -f rtl/common.f -f rtl/ingest.f dv/unit/ingest/tb_ingest.sv
INGEST_TESTS := gap late_burst latency_step early_step overflow relock playout_max playout_small \
  ingest_reset core_reset held_beat first_cycle_core first_cycle_ingest far_stale relock_gap \
  stale_drain count_fifo_full count_fifo_full_drained count_fifo_full_queued

# Cases run again with the ingest clock shifted by 9 time units against the core clock
INGEST_PHASE_TESTS := relock ingest_reset core_reset held_beat first_cycle_core first_cycle_ingest

.PHONY: test-ingest

# Build once, then run every case from random initial state on a fixed seed
test-ingest:
	@mkdir -p $(INGEST_BUILD)
	$(INGEST_VERILATOR) $(INGEST_VFLAGS) $(INGEST_SOURCES) --top-module tb_ingest \
	  -Mdir $(INGEST_BUILD) -o tb_ingest
	@failed=0; seed=1; \
	for run in $(INGEST_TESTS) $(addsuffix @9,$(INGEST_PHASE_TESTS)); do \
	  test=$${run%@*}; phase=0; name=$$test; \
	  case $$run in *@*) phase=$${run#*@}; name=$${test}_phase$$phase;; esac; \
	  echo "ingest: running $$name"; \
	  $(INGEST_BUILD)/tb_ingest +test=$$test +phase=$$phase +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +verilator+coverage+file+$(COV_DIR)/ingest_$$name.dat > $(INGEST_BUILD)/$$name.log 2>&1; \
	  status=$$?; \
	  cat $(INGEST_BUILD)/$$name.log; \
	  if [ $$status -ne 0 ] || ! grep -q "^TEST ingest_$$name PASS" $(INGEST_BUILD)/$$name.log; then \
	    failed=1; \
	    grep -q "^TEST ingest_$$name " $(INGEST_BUILD)/$$name.log || echo "TEST ingest_$$name FAIL"; \
	  fi; \
	  seed=$$((seed + 1)); \
	done; \
	exit $$failed
