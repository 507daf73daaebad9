# Synthesis and slow-corner timing on the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
SYNTH_BUILD ?= default
SYNTH_TIMEOUT ?= 0
SYNTH_FLOW_ARGS ?=
SYNTH_ROOT := $(abspath $(BUILD))/synth

# Units of each build, largest first so that make -j starts them early
SYNTH_UNITS_default := ring spectrometer packetizer fft pfb control channel resampler ingest \
  rotator model_eval scrub ecc_merge
SYNTH_UNITS_reduced := $(SYNTH_UNITS_default)
SYNTH_UNITS_correlator := packetizer fft pfb control channel resampler ingest rotator model_eval \
  scrub ecc_merge
SYNTH_UNITS ?= $(SYNTH_UNITS_$(SYNTH_BUILD))

# Partitions of the units past about 40,000 cells (syn/config.mk), the
# parent's own logic first
synth_partitions = resampler_own resampler_mac resampler_window resampler_coef pfb_own pfb_mac \
  pfb_cfg packetizer_own packetizer_region packetizer_beams packetizer_beam packetizer_spectrum \
  packetizer_stage fft_own $(foreach stage,$(1),fft_stage$(stage)) \
  $(foreach stage,$(2),fft_twiddle$(stage)) fft_reorder control_own control_table_port \
  control_counters control_commit control_stream_bank control_beam_bank ring_own ring_engine_east \
  ring_engine_west ring_rows ring_lanes ring_lane ring_tx ring_rx ring_rx_front ring_rx_entries \
  ring_rx_arrival
SYNTH_PARTITIONS_default := $(call synth_partitions,1 2 3 4 5 6 7 8 9 10 11 12 13,1 3 5 7 9 11)
SYNTH_PARTITIONS_reduced := $(call synth_partitions,4 5 6 7 8 9 10 11 12 13,5 7 9 11)
SYNTH_PARTITIONS ?= $(SYNTH_PARTITIONS_$(SYNTH_BUILD))
SYNTH_TARGETS := $(SYNTH_UNITS_default) $(SYNTH_PARTITIONS_default) skew top

# Run the flow with a clean environment, so that this make's variables stay out of it
synth_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(1)/tree/syn/config.mk EBC_BUILD=$(2) EBC_UNIT=$(3) \
  WORK_HOME=$(1)/flow NUM_CORES=1 $(SYNTH_FLOW_ARGS)

.PHONY: synth synth-table synth-partitions synth-partition-table $(addprefix synth-,$(SYNTH_TARGETS)) \
  $(addprefix synth-sta-,$(SYNTH_TARGETS))

# Synthesize every unit of the build, going on past a failing unit, then table them
synth:
	@-$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_UNITS)) SYNTH_BUILD=$(SYNTH_BUILD)
	@$(MAKE) --no-print-directory synth-table SYNTH_BUILD=$(SYNTH_BUILD)

synth-table:
	@FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/flow_table.py synth $(SYNTH_ROOT)/$(SYNTH_BUILD) $(SYNTH_UNITS) \
	  && echo "TEST synth_$(SYNTH_BUILD) PASS" \
	  || { echo "TEST synth_$(SYNTH_BUILD) FAIL"; exit 1; }

# Synthesize every partition of the build, going on past a failing one, then table them
synth-partitions:
	@-$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_PARTITIONS)) SYNTH_BUILD=$(SYNTH_BUILD)
	@$(MAKE) --no-print-directory synth-partition-table SYNTH_BUILD=$(SYNTH_BUILD)

synth-partition-table:
	@FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/flow_table.py parts $(SYNTH_ROOT)/$(SYNTH_BUILD) \
	  $(SYNTH_PARTITIONS) \
	  && echo "TEST synth_partitions_$(SYNTH_BUILD) PASS" \
	  || { echo "TEST synth_partitions_$(SYNTH_BUILD) FAIL"; exit 1; }

# Synthesize one unit, partition or the whole top and time it at the slow corner
$(addprefix synth-,$(SYNTH_TARGETS)): synth-%:
	@dir=$(SYNTH_ROOT)/$(SYNTH_BUILD)/$*; \
	echo "synth: copying the $(SYNTH_BUILD) build to $$dir/tree"; \
	rm -rf $$dir; mkdir -p $$dir/tree; cp -r rtl syn $$dir/tree/; \
	echo "synth: yosys on $*, log in $$dir/synth.log"; \
	timeout $(SYNTH_TIMEOUT) /usr/bin/time -v -o $$dir/synth_time.txt \
	  $(call synth_flow,$$dir,$(SYNTH_BUILD),$*) synth > $$dir/synth.log 2>&1 \
	  || { tail -30 $$dir/synth.log; echo "TEST synth_$(SYNTH_BUILD)_$* FAIL"; exit 1; }
	@$(MAKE) --no-print-directory synth-sta-$* SYNTH_BUILD=$(SYNTH_BUILD)

# Time a synthesized unit again, with the current constraints and scripts
$(addprefix synth-sta-,$(SYNTH_TARGETS)): synth-sta-%:
	@dir=$(SYNTH_ROOT)/$(SYNTH_BUILD)/$*; \
	results=$$dir/flow/results/asap7/ebc_$(SYNTH_BUILD)_$*/base; \
	rm -rf $$dir/tree/syn; cp -r syn $$dir/tree/; \
	echo "synth: static timing of $* at the slow corner, log in $$dir/sta.log"; \
	EBC_NETLIST=$$results/1_2_yosys.v EBC_SDC=$$dir/tree/syn/constraint.sdc \
	  EBC_REPORT=$$dir/report.txt EBC_FAILING=$$dir/failing_paths.tsv EBC_UNBUFFERED_RESET=1 \
	  EBC_BUILD=$(SYNTH_BUILD) EBC_UNIT=$* \
	  timeout $(SYNTH_TIMEOUT) $(call synth_flow,$$dir,$(SYNTH_BUILD),$*) run \
	  RUN_SCRIPT=$$dir/tree/syn/sta.tcl RUN_LOG_NAME_STEM=sta > $$dir/sta.log 2>&1 \
	  || { tail -30 $$dir/sta.log; echo "TEST synth_$(SYNTH_BUILD)_$* FAIL"; exit 1; }; \
	cat $$dir/report.txt; \
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/flow_table.py synth $(SYNTH_ROOT)/$(SYNTH_BUILD) $* \
	  && echo "TEST synth_$(SYNTH_BUILD)_$* PASS" \
	  || { echo "TEST synth_$(SYNTH_BUILD)_$* FAIL"; exit 1; }

# Place and route one partition of the reduced build at a time
PNR_BUILD ?= reduced
PNR_CORES ?= $(shell nproc)
PNR_PARTITIONS ?= ingest model_eval scrub ecc_merge rotator channel spectrometer skew \
  $(SYNTH_PARTITIONS_$(PNR_BUILD))

.PHONY: pnr pnr-table $(addprefix pnr-,$(SYNTH_UNITS_default) $(SYNTH_PARTITIONS_default) skew)

# Lay out every partition, going on past a failing one, then table them
pnr:
	@-$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_PARTITIONS)) PNR_BUILD=$(PNR_BUILD)
	@$(MAKE) --no-print-directory pnr-table PNR_BUILD=$(PNR_BUILD)

pnr-table:
	@$(PYTHON) syn/flow_table.py pnr $(abspath $(BUILD))/pnr/$(PNR_BUILD) $(PNR_PARTITIONS) \
	  && echo "TEST pnr_$(PNR_BUILD) PASS" \
	  || { echo "TEST pnr_$(PNR_BUILD) FAIL"; exit 1; }

$(addprefix pnr-,$(SYNTH_UNITS_default) $(SYNTH_PARTITIONS_default) skew): pnr-%:
	@dir=$(abspath $(BUILD))/pnr/$(PNR_BUILD)/$*; \
	logs=$$dir/flow/logs/asap7/ebc_$(PNR_BUILD)_$*/base; \
	echo "pnr: copying the $(PNR_BUILD) build to $$dir/tree"; \
	rm -rf $$dir; mkdir -p $$dir/tree; cp -r rtl syn $$dir/tree/; \
	echo "pnr: flow on $*, log in $$dir/flow.log"; \
	timeout $(SYNTH_TIMEOUT) /usr/bin/time -v -o $$dir/flow_time.txt \
	  $(call synth_flow,$$dir,$(PNR_BUILD),$*) NUM_CORES=$(PNR_CORES) finish > $$dir/flow.log 2>&1 \
	  || { tail -30 $$dir/flow.log; echo "TEST pnr_$(PNR_BUILD)_$* FAIL"; exit 1; }; \
	echo "pnr: routed timing of $* at both corners, log in $$dir/sta.log"; \
	EBC_REPORT=$$dir/pnr_report.txt EBC_BUILD=$(PNR_BUILD) EBC_UNIT=$* \
	  timeout $(SYNTH_TIMEOUT) $(call synth_flow,$$dir,$(PNR_BUILD),$*) run \
	  RUN_SCRIPT=$$dir/tree/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=pnr_sta > $$dir/sta.log 2>&1 \
	  || { tail -30 $$dir/sta.log; echo "TEST pnr_$(PNR_BUILD)_$* FAIL"; exit 1; }; \
	cat $$dir/pnr_report.txt; \
	$(PYTHON) syn/flow_table.py pnr $(abspath $(BUILD))/pnr/$(PNR_BUILD) $* \
	  && echo "TEST pnr_$(PNR_BUILD)_$* PASS" \
	  || { echo "TEST pnr_$(PNR_BUILD)_$* FAIL"; exit 1; }
include syn/netlist.mk
