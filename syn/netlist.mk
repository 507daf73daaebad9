# Gate-level checks of synthesized netlists, outside CI

NETLIST_BUILD ?= reduced
NETLIST_UNIT ?= top
NETLIST_TEST ?= top_basic
NETLIST_TB ?= tb10
NETLIST_KNOWN ?= valid|ready|last|sop|pslverr|irq|init_done
NETLIST_ROOT = $(abspath $(BUILD))/netlist/$(NETLIST_BUILD)/$(NETLIST_UNIT)
NETLIST_FILE ?= $(SYNTH_ROOT)/$(NETLIST_BUILD)/$(NETLIST_UNIT)/flow/results/asap7/ebc_$(NETLIST_BUILD)_$(NETLIST_UNIT)/base/1_2_yosys.v
NETLIST_CELLS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
  AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v \
  SEQ_RVT_TT_220101.v)
NETLIST_MACROS = $(wildcard dv/unit/common/macros/*.sv)
IVERILOG ?= iverilog
VVP ?= vvp

# Read the unit's module and parameters from the flow setup
netlist_setting = $(shell printf 'ebc-print:\n\t@echo $$(%s)\n' '$(1)' | \
  $(MAKE) -s --no-print-directory -f syn/config.mk -f - EBC_TREE=$(CURDIR) \
  EBC_BUILD=$(NETLIST_BUILD) EBC_UNIT=$(NETLIST_UNIT) ebc-print)
NETLIST_MODULE = $(call netlist_setting,EBC_MODULE_$(NETLIST_UNIT))
NETLIST_PARAMS = $(call netlist_setting,EBC_PARAMS_$(NETLIST_UNIT))

.PHONY: netlist-xcheck netlist-top-test

# Reset the netlist from unknown state in Icarus and check its control outputs
netlist-xcheck:
	@dir=$(NETLIST_ROOT)/xcheck; module="$(NETLIST_MODULE)"; \
	test -n "$$module" || { echo "TEST netlist_xcheck FAIL"; exit 1; }; \
	test -f $(NETLIST_FILE) || { echo "netlist: no netlist $(NETLIST_FILE)"; \
	  echo "netlist: run make synth-$(NETLIST_UNIT) SYNTH_BUILD=$(NETLIST_BUILD) first"; \
	  echo "TEST netlist_xcheck_$$module FAIL"; exit 1; }; \
	rm -rf $$dir; mkdir -p $$dir; \
	$(PYTHON) syn/netlist.py gate $(NETLIST_FILE) $$dir/gate.v $$module && \
	$(PYTHON) syn/netlist.py xtb $(NETLIST_FILE) $$module '$(NETLIST_KNOWN)' $$dir/tb_xcheck.v && \
	echo "netlist: compiling $$module in Icarus, log in $$dir/xcheck.log" && \
	$(IVERILOG) -g2012 -o $$dir/xcheck.vvp -s tb_xcheck $$dir/tb_xcheck.v $$dir/gate.v \
	  $(NETLIST_CELLS) $(NETLIST_MACROS) > $$dir/xcheck.log 2>&1 && \
	$(VVP) -n $$dir/xcheck.vvp >> $$dir/xcheck.log 2>&1; \
	grep -E "^(xcheck|TEST)" $$dir/xcheck.log; \
	grep -qx "TEST netlist_xcheck_$$module PASS" $$dir/xcheck.log \
	  || { tail -n 20 $$dir/xcheck.log; echo "TEST netlist_xcheck_$$module FAIL"; exit 1; }

# Run one single-node top-level test with the netlist in place of the unit's RTL
netlist-top-test:
	@dir=$(NETLIST_ROOT)/top_test; module="$(NETLIST_MODULE)"; \
	params="$(NETLIST_PARAMS)"; \
	test -n "$$module" || { echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	test -f $(NETLIST_FILE) || { echo "netlist: no netlist $(NETLIST_FILE)"; \
	  echo "netlist: run make synth-$(NETLIST_UNIT) SYNTH_BUILD=$(NETLIST_BUILD) first"; \
	  echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	rtl_file=$$(grep -l "^module $$module\b" rtl/*/*.sv); \
	rm -rf $$dir; mkdir -p $$dir/src; \
	$(PYTHON) syn/netlist.py gate $(NETLIST_FILE) $$dir/src/gate.v $$module && \
	$(PYTHON) syn/netlist.py wrap $$rtl_file $$module $$dir/src $$params || \
	  { echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	awk 'function expand(name, line) { \
	  while ((getline line < name) > 0) { \
	    if (line ~ /^-f /) expand(substr(line, 4)); else if (line != "") print line } \
	  close(name) } BEGIN { expand("rtl/ebc_default.f") }' | grep -vx "$$rtl_file" > $$dir/src/netlist.f; \
	printf '%s\n' $$dir/src/$${module}_rtl.sv $$dir/src/$${module}_wrap.sv $$dir/src/gate.v \
	  $(NETLIST_CELLS) $(NETLIST_MACROS) >> $$dir/src/netlist.f; \
	echo "netlist: building $(NETLIST_TB) with the $(NETLIST_BUILD) netlist of $$module"; \
	$(MAKE) --no-print-directory $$dir/tb/$(NETLIST_TB)/sim BUILD=$$dir COV_VFLAGS= \
	  TB_RTL="-f $$dir/src/netlist.f" || { echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	dv/tb/run_tests.sh $$dir/tb dv/tests/cases/top_tests.txt $(NETLIST_TEST) $$dir/cov; \
	log=$$dir/tb/top_tests/$(NETLIST_TEST).log; \
	grep "runs the gate-level netlist" $$log \
	  || { echo "netlist: no instance took the netlist, so the test ran on RTL only"; \
	    echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }; \
	grep -qx "TEST $(NETLIST_TEST) PASS" $$log \
	  && echo "TEST netlist_$(NETLIST_TEST) PASS" \
	  || { echo "TEST netlist_$(NETLIST_TEST) FAIL"; exit 1; }
