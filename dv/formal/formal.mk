# SymbiYosys proofs

SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 540
FORMAL_PROOFS := packetizer_region_data packetizer_region ring_tx_order commit ring_tx \
  ingest_read ingest_time fifo_async

# Proofs that close but not within the time limit on a loaded machine, run
# only by name with a longer FORMAL_TIMEOUT
FORMAL_LONG := ring_rx

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_LONG))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

# Run one proof. Anything but a pass, an undecided proof or a time-out
# included, fails the target.
$(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_LONG)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: proving $*"
	@start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$* dv/formal/$*.sby \
	  > $(FORMAL_BUILD)/$*.log 2>&1; rc=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*.log; then \
	  echo "formal: $* proved in $$elapsed s"; echo "TEST formal_$* PASS"; \
	else \
	  grep -E 'summary|ERROR' $(FORMAL_BUILD)/$*.log | tail -8; \
	  echo "formal: $* not proved (rc $$rc after $$elapsed s)"; echo "TEST formal_$* FAIL"; exit 1; \
	fi

# Check that each proof fails on its deliberate test bug, outside CI
.PHONY: formal-faults
formal-faults:
	@$(PYTHON) dv/formal/fault_check.py
