# SymbiYosys proofs

SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 360
FORMAL_PROOFS := fifo_async ingest_time ingest_read commit ring_rx ring_tx ring_tx_order \
  packetizer_region

# Harnesses whose proofs do not fit the time limit, run only by name
FORMAL_OPEN := packetizer_region_data

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_OPEN))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

# Run one proof. Anything but a pass, an undecided proof or a time-out
# included, fails the target.
$(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_OPEN)): formal-%:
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
