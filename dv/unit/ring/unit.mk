# Ring transport unit test

UNIT_TESTS += test-ring-unit

RING_UNIT_BUILD := $(BUILD)/ring_unit
RING_UNIT_VFLAGS := $(if $(VFLAGS_SIM),$(VFLAGS_SIM),--binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style)

# Compile the C++ at -O1 instead of the -Os default of Verilator. The
# deliberate test bug runner sets -O0, because it runs a single case and the
# build then takes most of its time.
RING_UNIT_C_OPT ?= -O1
RING_UNIT_OPT ?= -MAKEFLAGS OPT_FAST=$(RING_UNIT_C_OPT) -MAKEFLAGS OPT_GLOBAL=$(RING_UNIT_C_OPT)

RING_UNIT_FILES := $(sort $(wildcard rtl/ring/*.sv))
RING_UNIT_RTL := $(filter %_pkg.sv,$(RING_UNIT_FILES)) $(filter-out %_pkg.sv,$(RING_UNIT_FILES)) \
  rtl/rotator/ebc_sincos_rom.sv

.PHONY: test-ring-unit

# Compare every ring packet and tail unit of one node with the model in the
# testbench. The reset from random flop contents runs on its own first, because
# an assertion stops the simulation, and the cases then start from zeros.
test-ring-unit:
	@mkdir -p $(RING_UNIT_BUILD)
	@test -n "$(RING_UNIT_FILES)" || { echo "test-ring-unit: no RTL in rtl/ring"; echo "TEST ring_build FAIL"; exit 1; }
	$(VERILATOR) $(RING_UNIT_VFLAGS) $(RING_UNIT_OPT) -f rtl/common.f $(RING_UNIT_RTL) -Idv/unit/ring -Idv/unit/common \
	  dv/unit/ring/tb_ring.sv --top-module tb_ring -Mdir $(RING_UNIT_BUILD) -o tb_ring
	@$(RING_UNIT_BUILD)/tb_ring +verilator+rand+reset+2 +verilator+seed+17 +reset_only \
	  > $(RING_UNIT_BUILD)/random_reset.log 2>&1; \
	if grep -q '^TEST ring_random_reset PASS' $(RING_UNIT_BUILD)/random_reset.log; then \
	  echo "TEST ring_random_reset PASS"; \
	else \
	  grep -m3 -E '%Error|error at' $(RING_UNIT_BUILD)/random_reset.log; \
	  echo "TEST ring_random_reset FAIL"; \
	fi
	$(RING_UNIT_BUILD)/tb_ring +verilator+rand+reset+0 +verilator+seed+17 $(if $(CASE),+case=$(CASE))
