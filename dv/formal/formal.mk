# SymbiYosys proofs

SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal

# Limit each proof by the processor time of each of its processes (ulimit
# -t), which a loaded machine does not stretch as it does wall-clock time,
# with a wide wall-clock limit behind it. The receive queue's proof keeps a
# larger limit and starts first, although at 8 data slots it took 13 s of
# processor time (make formal-ring_rx). The region's bounded data proof
# keeps a larger limit too, because its harness follows a packet dropped
# before its grant and took about 540 s of processor time at depth 19.
FORMAL_CPU ?= 540
FORMAL_RING_RX_CPU ?= 900
FORMAL_REGION_DATA_CPU ?= 1200
FORMAL_TIMEOUT ?= 3600
FORMAL_PROOFS := ring_rx packetizer_region_data packetizer_region packetizer_region_overrun \
  packetizer_reader packetizer_reader_cover \
  ring_tx_order commit ring_tx mac_sum \
  ingest_read ingest_read_cover ingest_time ingest_write ingest_write_cover fifo_async
formal_cpu_ring_rx := $(FORMAL_RING_RX_CPU)
formal_cpu_packetizer_region_data := $(FORMAL_REGION_DATA_CPU)
formal_cpu = $(or $(formal_cpu_$(1)),$(FORMAL_CPU))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

# Run one proof. Anything but a pass, an undecided proof or a time-out
# included, fails the target.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: proving $*, limits $(call formal_cpu,$*) s of processor time per process and $(FORMAL_TIMEOUT) s wall-clock"
	@start=$$(date +%s); \
	( ulimit -t $(call formal_cpu,$*); \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$* dv/formal/$*.sby \
	    > $(FORMAL_BUILD)/$*.log 2>&1; rc=$$?; times > $(FORMAL_BUILD)/$*.times; exit $$rc ); rc=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	cpu=$$(awk 'function seconds(text, parts) { split(text, parts, "m"); return 60 * parts[1] + parts[2] } \
	  FNR == 2 { printf "%.0f", seconds($$1) + seconds($$2) }' $(FORMAL_BUILD)/$*.times); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*.log; then \
	  echo "formal: $* proved in $$elapsed s ($$cpu s of processor time)"; echo "TEST formal_$* PASS"; \
	else \
	  grep -E 'summary|ERROR' $(FORMAL_BUILD)/$*.log | tail -8; \
	  echo "formal: $* not proved (rc $$rc after $$elapsed s, $$cpu s of processor time)"; \
	  echo "TEST formal_$* FAIL"; exit 1; \
	fi

# Check that each proof fails on its deliberate test bug, outside CI. FAULTS
# picks rows by proof or by row name, for example FAULTS=ring_tx_order:crc.
FAULTS ?=
.PHONY: formal-faults
formal-faults:
	@$(PYTHON) dv/formal/fault_check.py $(FAULTS)
