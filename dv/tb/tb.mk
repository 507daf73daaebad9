# Top-level testbench builds and tests

TB_BUILD := $(BUILD)/tb
TB_LIST := dv/tests/cases/top_tests.txt
TB_REDUCED_LIST := dv/tests/cases/reduced_tests.txt
TB_LONG_LIST := dv/tests/cases/long_tests.txt
TB_VFLAGS := $(VFLAGS_SIM) --timescale 1ns/1ns
TB_RTL ?= -f rtl/ebc_default.f

# Compile the C++ at -O1 instead of Verilator's -Os, and the initial code at
# -O0. At -Os GCC took more than nine minutes on one 13,000-line sequential
# function of the four-node harness that -O1 compiles in 27 s.
TB_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_SOURCES := $(TB_RTL) +incdir+dv/model +incdir+dv/tb +incdir+$(TB_BUILD)/gen \
  dv/model/ebc_ref_pkg.sv dv/tb/ebc_tb_if.sv dv/tb/ebc_tb_link.sv dv/tb/ebc_tb_pkg.sv \
  dv/tb/ebc_tb_top.sv
TB_DEPS := $(wildcard rtl/*.f rtl/*/*.sv rtl/include/*.svh dv/model/* dv/tb/*.sv dv/tb/*.svh) \
  $(TB_BUILD)/gen/ebc_regs.svh dv/coverage/testbench.vlt

TB_PARAMS_tb10 := -GNumNodes=1 -GNumStreams=4 -GMaxLog2N=10
TB_PARAMS_tb13 := -GNumNodes=1 -GNumStreams=4 -GMaxLog2N=13
TB_PARAMS_ring := -GNumNodes=4 -GNumStreams=4 -GMaxLog2N=10
TB_PARAMS_ring13 := -GNumNodes=4 -GNumStreams=4 -GMaxLog2N=13

# One node with the top parameters of the reduced build's file list, outside CI
TB_PARAMS_reduced := -GNumNodes=1 $(filter -G%,$(shell cat rtl/ebc_reduced.f))

# Names of the tests of one list whose build matches a pattern
tb_names = $(shell awk '!/^\#/ && NF >= 3 && $$2 $(2) { print $$1 }' $(1))
TB_TOP_NAMES := $(call tb_names,$(TB_LIST),!~ /^ring/)
TB_RING_NAMES := $(call tb_names,$(TB_LIST),~ /^ring/)
TB_LONG_NAMES := $(call tb_names,$(TB_LONG_LIST),~ /./)
TB_REDUCED_NAMES := $(call tb_names,$(TB_REDUCED_LIST),~ /./)

TOP_TESTS += test-ring test-top

.PHONY: test-top test-ring test-long test-throughput test-reduced

# Turn the plain defines of the register header into SystemVerilog parameters
$(TB_BUILD)/gen/ebc_regs.svh: sw/ebc_regs.h
	@mkdir -p $(@D)
	@sed -n -e 's/^#define \(EBC_[A-Z0-9_]*\) 0x\([0-9A-Fa-f]*\)u$$/localparam int unsigned \1 = 32'"'"'h\2;/p' \
	  -e 's/^#define \(EBC_[A-Z0-9_]*\) \([0-9]*\)u$$/localparam int unsigned \1 = \2;/p' $< > $@

# The four-node harnesses count only the cover points. Their RTL lines are
# the single-node harness's four times over, and line points would make them
# about half again as large to compile and slower to run.
$(TB_BUILD)/ring/verilated $(TB_BUILD)/ring13/verilated: COV_VFLAGS := --coverage-user

# Verilate and compile in two steps, so that the single-node harnesses can be
# verilated beside the four-node one while their C++ compile waits for it
$(TB_BUILD)/%/verilated: $(TB_DEPS)
	$(call verilate_step,$(TB_BUILD)/$*/sim,ebc_tb_top,$(TB_VFLAGS) $(TB_PARAMS_$*) $(TB_SOURCES))
	@touch $@

$(TB_BUILD)/%/sim: $(TB_BUILD)/%/verilated
	$(call compile_step,$@,ebc_tb_top,$(TB_OPT))

# Build that the single-node harnesses' C++ compile and tests wait for. CI
# names the four-node harness here, because its compile and then the
# four-node tests make the longest chain of make test, and a compile or test
# that starts first holds make's job slots.
TB_FIRST ?=
$(filter-out $(TB_FIRST),$(TB_BUILD)/tb10/sim $(TB_BUILD)/tb13/sim): | $(TB_FIRST)

# One target per test so that make -j runs them side by side
define TB_TEST_RULE
.PHONY: tb-run-$(1)
tb-run-$(1): $(TB_BUILD)/$(3)/sim | $(if $(filter ring%,$(3)),,$(TB_FIRST))
	@dv/tb/run_tests.sh $(TB_BUILD) $(2) $(1) $(BUILD)/cov
endef
tb_build = $(shell awk '$$1 == "$(1)" { print $$2; exit }' $(2))
$(foreach name,$(TB_TOP_NAMES) $(TB_RING_NAMES), \
  $(eval $(call TB_TEST_RULE,$(name),$(TB_LIST),$(call tb_build,$(name),$(TB_LIST)))))

# Long forms of the random tests and the throughput run, outside CI. A long
# form that shares its name with a CI test runs as tb-long-<name>.
define TB_LONG_RULE
.PHONY: tb-long-$(1)
tb-long-$(1): export TB_TIME_LIMIT = 14400
tb-long-$(1): $(TB_BUILD)/$(2)/sim
	@dv/tb/run_tests.sh $(TB_BUILD) $(TB_LONG_LIST) $(1) $(BUILD)/cov_long
$(if $(filter $(1),$(TB_TOP_NAMES) $(TB_RING_NAMES)),,.PHONY: tb-run-$(1)
tb-run-$(1): tb-long-$(1))
endef
$(foreach name,$(TB_LONG_NAMES), \
  $(eval $(call TB_LONG_RULE,$(name),$(call tb_build,$(name),$(TB_LONG_LIST)))))

# Tests on the reduced build's parameters, outside CI
define TB_REDUCED_RULE
.PHONY: tb-reduced-$(1)
tb-reduced-$(1): $(TB_BUILD)/$(2)/sim
	@dv/tb/run_tests.sh $(TB_BUILD) $(TB_REDUCED_LIST) $(1) $(BUILD)/cov_reduced
endef
$(foreach name,$(TB_REDUCED_NAMES), \
  $(eval $(call TB_REDUCED_RULE,$(name),$(call tb_build,$(name),$(TB_REDUCED_LIST)))))

test-top: $(addprefix tb-run-,$(TB_TOP_NAMES))
test-ring: $(addprefix tb-run-,$(TB_RING_NAMES))
test-long: $(addprefix tb-long-,$(TB_LONG_NAMES))
test-reduced: $(addprefix tb-reduced-,$(TB_REDUCED_NAMES))

# Four nodes at 8,192 points with a wall-clock limit of four hours
test-throughput: tb-long-throughput
