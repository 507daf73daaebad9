# Top-level testbench builds and tests

TB_BUILD := $(BUILD)/tb
TB_LIST := dv/tests/cases/top_tests.txt
TB_VERILATOR := $(or $(VERILATOR),verilator)
# Compile the top-level simulators on every core unless JOBS is given, because
# they are the longest builds of make test
TB_JOBS := $(if $(filter command line environment,$(origin JOBS)),$(JOBS),$(shell nproc))
TB_VFLAGS := --binary --timing --assert -j $(TB_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ns $(COV_VFLAGS)
TB_RTL ?= -f rtl/ebc_default.f
TB_SOURCES := $(TB_RTL) +incdir+dv/model +incdir+dv/tb +incdir+$(TB_BUILD)/gen \
  dv/model/ebc_ref_pkg.sv dv/tb/ebc_tb_if.sv dv/tb/ebc_tb_link.sv dv/tb/ebc_tb_pkg.sv \
  dv/tb/ebc_tb_top.sv
TB_DEPS := $(wildcard rtl/*.f rtl/*/*.sv rtl/include/*.svh dv/model/* dv/tb/*.sv dv/tb/*.svh) \
  $(TB_BUILD)/gen/ebc_regs.svh

TB_PARAMS_tb10 := -GNumNodes=1 -GNumStreams=4 -GMaxLog2N=10
TB_PARAMS_tb13 := -GNumNodes=1 -GNumStreams=4 -GMaxLog2N=13
TB_PARAMS_ring := -GNumNodes=4 -GNumStreams=4 -GMaxLog2N=10
TB_PARAMS_ring13 := -GNumNodes=4 -GNumStreams=4 -GMaxLog2N=13

TB_TOP_NAMES := $(shell awk '!/^\#/ && NF == 3 && $$2 !~ /^ring/ { print $$1 }' $(TB_LIST))
TB_RING_NAMES := $(shell awk '!/^\#/ && NF == 3 && $$2 == "ring" { print $$1 }' $(TB_LIST))

TOP_TESTS += test-top test-ring

.PHONY: test-top test-ring test-throughput

# Turn the plain defines of the register header into SystemVerilog parameters
$(TB_BUILD)/gen/ebc_regs.svh: sw/ebc_regs.h
	@mkdir -p $(@D)
	@sed -n -e 's/^#define \(EBC_[A-Z0-9_]*\) 0x\([0-9A-Fa-f]*\)u$$/localparam int unsigned \1 = 32'"'"'h\2;/p' \
	  -e 's/^#define \(EBC_[A-Z0-9_]*\) \([0-9]*\)u$$/localparam int unsigned \1 = \2;/p' $< > $@

# A failed build leaves no simulator, and its tests then report FAIL
$(TB_BUILD)/%/sim: $(TB_DEPS)
	@mkdir -p $(TB_BUILD)/$*
	@echo "tb: building $*, log in $(TB_BUILD)/$*/build.log"
	@$(TB_VERILATOR) $(TB_VFLAGS) $(TB_PARAMS_$*) $(TB_SOURCES) --top-module ebc_tb_top \
	  -Mdir $(TB_BUILD)/$*/obj -o ../sim > $(TB_BUILD)/$*/build.log 2>&1 \
	  || { tail -n 30 $(TB_BUILD)/$*/build.log; rm -f $@; echo "tb: build $* failed"; }

# One target per test so that make -j runs them side by side
define TB_TEST_RULE
.PHONY: tb-run-$(1)
tb-run-$(1): $(TB_BUILD)/$(2)/sim
	@COV_DIR=$(COV_DIR) dv/tb/run_tests.sh $(TB_BUILD) $(2) $(TB_LIST) $(1) \
	  && touch $(TB_BUILD)/$(1).pass || rm -f $(TB_BUILD)/$(1).pass
endef
$(foreach name,$(TB_TOP_NAMES) $(TB_RING_NAMES) throughput,$(eval $(call TB_TEST_RULE,$(name),$(shell awk '$$1 == "$(name)" { print $$2 }' $(TB_LIST)))))

test-top: $(addprefix tb-run-,$(TB_TOP_NAMES))
	@failed=0; for name in $(TB_TOP_NAMES); do \
	  [ -f $(TB_BUILD)/$$name.pass ] || { echo "tb: $$name failed"; failed=1; }; done; \
	exit $$failed

test-ring: $(addprefix tb-run-,$(TB_RING_NAMES))
	@failed=0; for name in $(TB_RING_NAMES); do \
	  [ -f $(TB_BUILD)/$$name.pass ] || { echo "tb: $$name failed"; failed=1; }; done; \
	exit $$failed

# The throughput target at 8,192 points on the four-node ring, outside CI, with
# a wall-clock limit of four hours instead of the half hour of the other tests
test-throughput: export TB_TIME_LIMIT = 14400
test-throughput: tb-run-throughput
	@[ -f $(TB_BUILD)/throughput.pass ]
