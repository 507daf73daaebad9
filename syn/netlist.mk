# Gate-level checks of synthesized netlists, outside CI

NETLIST_BUILD ?= reduced
NETLIST_UNIT ?= top
NETLIST_TEST ?= top_basic
NETLIST_KNOWN ?= valid|ready|last|sop|pslverr|irq|init_done
NETLIST_KNOWN_BITS ?=
NETLIST_FILE ?=
IVERILOG ?= iverilog
VVP ?= vvp

# Single-node harness and test list of the build. The reduced build has its
# own harness, so that every unit's synthesized parameters meet an instance.
NETLIST_LIST_reduced := dv/tests/cases/reduced_tests.txt
NETLIST_LIST ?= $(or $(NETLIST_LIST_$(NETLIST_BUILD)),dv/tests/cases/top_tests.txt)
NETLIST_TB = $(shell awk '!/^\#/ && $$1 == "$(NETLIST_TEST)" { print $$2; exit }' $(NETLIST_LIST))

# Several units in one run share a folder named after all of them
netlist_space := $(subst ,, )
NETLIST_NAME = $(subst $(netlist_space),-,$(strip $(NETLIST_UNIT)))
NETLIST_ROOT = $(abspath $(BUILD))/netlist/$(NETLIST_BUILD)/$(NETLIST_NAME)
netlist_file = $(or $(NETLIST_FILE),$(SYNTH_ROOT)/$(NETLIST_BUILD)/$(1)/flow/results/asap7/ebc_$(NETLIST_BUILD)_$(1)/base/1_2_yosys.v)
NETLIST_GATES = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
  AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
NETLIST_CELLS = $(NETLIST_GATES) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v

# Verilator takes the project's flop models in place of the flow's (syn/ebc_asap7_flops.sv)
NETLIST_SIM_CELLS = $(NETLIST_GATES) syn/ebc_asap7_flops.sv
NETLIST_MACROS = $(wildcard dv/unit/common/macros/*.sv)

# Read a unit's module and parameters from the flow setup
netlist_setting = $(shell printf 'ebc-print:\n\t@echo $$(%s)\n' '$(1)' | \
  $(MAKE) -s --no-print-directory -f syn/config.mk -f - EBC_TREE=$(CURDIR) \
  EBC_BUILD=$(NETLIST_BUILD) EBC_UNIT=$(2) ebc-print)
netlist_module = $(call netlist_setting,EBC_MODULE_$(1),$(1))
netlist_params = $(call netlist_setting,EBC_PARAMS_$(1),$(1))
NETLIST_MODULE = $(call netlist_module,$(NETLIST_UNIT))

# One word per unit for the shell: unit, module, file and parameters, joined by colons
NETLIST_ENTRIES = $(foreach unit,$(NETLIST_UNIT),$(unit):$(call netlist_module,$(unit)):$(call \
  netlist_file,$(unit)):$(subst $(netlist_space),:,$(strip $(call netlist_params,$(unit)))))

.PHONY: netlist-xcheck netlist-top-test

# Reset the netlist from unknown state in Icarus and check its control outputs
netlist-xcheck:
	@dir=$(NETLIST_ROOT)/xcheck; module="$(NETLIST_MODULE)"; file=$(call netlist_file,$(NETLIST_UNIT)); \
	test $(words $(NETLIST_UNIT)) -eq 1 || { echo "netlist: the X check takes one unit"; \
	  echo "TEST netlist_xcheck FAIL"; exit 1; }; \
	test -n "$$module" || { echo "TEST netlist_xcheck FAIL"; exit 1; }; \
	test -f $$file || { echo "netlist: no netlist $$file"; \
	  echo "netlist: run make synth-$(NETLIST_UNIT) SYNTH_BUILD=$(NETLIST_BUILD) first"; \
	  echo "TEST netlist_xcheck_$$module FAIL"; exit 1; }; \
	rm -rf $$dir; mkdir -p $$dir; \
	$(PYTHON) syn/netlist.py gate $$file $$dir/gate.v $$module gate_ && \
	$(PYTHON) syn/netlist.py xtb $$file $$module '$(NETLIST_KNOWN)' $$dir/tb_xcheck.v \
	  '$(NETLIST_KNOWN_BITS)' && \
	echo "netlist: compiling $$module in Icarus, log in $$dir/xcheck.log" && \
	$(IVERILOG) -g2012 -o $$dir/xcheck.vvp -s tb_xcheck $$dir/tb_xcheck.v $$dir/gate.v \
	  $(NETLIST_CELLS) $(NETLIST_MACROS) > $$dir/xcheck.log 2>&1 && \
	$(VVP) -n $$dir/xcheck.vvp >> $$dir/xcheck.log 2>&1; \
	grep -E "^(xcheck|TEST)" $$dir/xcheck.log; \
	grep -qx "TEST netlist_xcheck_$$module PASS" $$dir/xcheck.log \
	  || { tail -n 20 $$dir/xcheck.log; echo "TEST netlist_xcheck_$$module FAIL"; exit 1; }

# Run one single-node top-level test with the netlists in place of the units' RTL
netlist-top-test:
	@dir=$(NETLIST_ROOT)/top_test; tb="$(NETLIST_TB)"; \
	test -n "$$tb" || { echo "netlist: $(NETLIST_TEST) is not in $(NETLIST_LIST)"; \
	  echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	test $(words $(NETLIST_UNIT)) -eq 1 -o -z "$(NETLIST_FILE)" || { \
	  echo "netlist: NETLIST_FILE names the netlist of one unit only"; \
	  echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	rm -rf $$dir; mkdir -p $$dir/src; \
	awk 'function expand(name, line) { \
	  while ((getline line < name) > 0) { \
	    if (line ~ /^-f /) expand(substr(line, 4)); else if (line != "") print line } \
	  close(name) } BEGIN { expand("rtl/ebc_default.f") }' > $$dir/src/rtl.f; \
	: > $$dir/src/units.f; modules=; \
	for entry in $(NETLIST_ENTRIES); do \
	  case "$$entry" in *::*) echo "netlist: $${entry%%:*} names no module"; \
	    echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1;; esac; \
	  set -- $$(echo "$$entry" | tr : ' '); unit=$$1; module=$$2; file=$$3; shift 3; \
	  test -f $$file || { echo "netlist: no netlist $$file"; \
	    echo "netlist: run make synth-$$unit SYNTH_BUILD=$(NETLIST_BUILD) first"; \
	    echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	  rtl_file=$$(grep -l "^module $$module\b" rtl/*/*.sv); \
	  grep -vx "$$rtl_file" $$dir/src/rtl.f > $$dir/src/rtl.f.next; mv $$dir/src/rtl.f.next $$dir/src/rtl.f; \
	  $(PYTHON) syn/netlist.py gate $$file $$dir/src/$${unit}_gate.v $$module gate_$${unit}_ && \
	  $(PYTHON) syn/netlist.py wrap $$rtl_file $$module $$dir/src gate_$${unit}_ "$$@" || \
	    { echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	  printf '%s\n' $$dir/src/$${module}_rtl.sv $$dir/src/$${module}_wrap.sv \
	    $$dir/src/$${unit}_gate.v >> $$dir/src/units.f; \
	  modules="$$modules $$module"; \
	done; \
	cat $$dir/src/rtl.f $$dir/src/units.f > $$dir/src/netlist.f; \
	printf '%s\n' $(NETLIST_SIM_CELLS) $(NETLIST_MACROS) >> $$dir/src/netlist.f; \
	echo "netlist: building $$tb with the $(NETLIST_BUILD) netlists of$$modules"; \
	$(MAKE) --no-print-directory $$dir/tb/$$tb/sim BUILD=$$dir COV_VFLAGS= \
	  TB_RTL="-f $$dir/src/netlist.f" || { echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	dv/tb/run_tests.sh $$dir/tb $(NETLIST_LIST) $(NETLIST_TEST) $$dir/cov; \
	log=$$dir/tb/$$(basename $(NETLIST_LIST) .txt)/$(NETLIST_TEST).log; \
	for module in $$modules; do \
	  grep "runs the gate-level netlist of $$module\$$" $$log \
	    || { echo "netlist: no instance took the netlist of $$module"; \
	      echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	done; \
	grep -qx "TEST $(NETLIST_TEST) PASS" $$log \
	  && echo "TEST netlist_$(NETLIST_TEST) PASS" \
	  || { echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }
