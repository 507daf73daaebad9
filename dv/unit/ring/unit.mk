# Ring transport unit test

UNIT_TESTS += test-ring-unit

RING_UNIT_BUILD := $(BUILD)/ring_unit

# Compile the C++ at -O1 instead of the -Os default of Verilator. The
# deliberate test bug runner sets -O0, because it runs a single case and the
# build then takes most of its time.
RING_UNIT_C_OPT ?= -O1
RING_UNIT_OPT ?= OPT_FAST=$(RING_UNIT_C_OPT) OPT_GLOBAL=$(RING_UNIT_C_OPT)

RING_UNIT_FILES := $(sort $(wildcard rtl/ring/*.sv))
RING_UNIT_RTL := $(filter %_pkg.sv,$(RING_UNIT_FILES)) $(filter-out %_pkg.sv,$(RING_UNIT_FILES)) \
  rtl/rotator/ebc_sincos_rom.sv

.PHONY: test-ring-unit test-ring-unit-reset test-ring-unit-cases

$(RING_UNIT_BUILD)/tb_ring: $(SIM_DEPS) $(wildcard dv/unit/ring/*.sv dv/unit/ring/*.svh)
	@test -n "$(RING_UNIT_FILES)" || { echo "test-ring-unit: no RTL in rtl/ring"; exit 1; }
	$(call verilate,$@,tb_ring,$(VFLAGS_SIM) -f rtl/common.f $(RING_UNIT_RTL) -Idv/unit/ring -Idv/unit/common \
	  dv/unit/ring/tb_ring.sv,$(RING_UNIT_OPT))

# Compare every ring packet and tail unit of one node with the model in the
# testbench. The reset from random flop contents runs on its own, because an
# assertion stops the simulation, and the cases then start from zeros.
test-ring-unit: test-ring-unit-reset test-ring-unit-cases

test-ring-unit-reset: $(RING_UNIT_BUILD)/tb_ring
	@$(RUN_SIM) $< +verilator+rand+reset+2 +verilator+seed+17 +reset_only $(call cov_file,ring_unit_reset) \
	  > $(RING_UNIT_BUILD)/random_reset.log 2>&1; \
	if grep -q '^TEST ring_random_reset PASS' $(RING_UNIT_BUILD)/random_reset.log; then \
	  echo "TEST ring_random_reset PASS"; \
	else \
	  grep -m3 -E '%Error|error at' $(RING_UNIT_BUILD)/random_reset.log; \
	  echo "TEST ring_random_reset FAIL"; \
	  exit 1; \
	fi

# Fail on a failing case too, because the simulator ends normally after one
test-ring-unit-cases: $(RING_UNIT_BUILD)/tb_ring
	@$(RUN_SIM) $< +verilator+rand+reset+0 +verilator+seed+17 $(call cov_file,ring_unit) $(CASE_PLUSARG) \
	  > $(RING_UNIT_BUILD)/cases.log 2>&1; status=$$?; \
	cat $(RING_UNIT_BUILD)/cases.log; \
	if [ $$status -ne 0 ] || grep -q '^TEST .* FAIL' $(RING_UNIT_BUILD)/cases.log \
	  || ! grep -q '^TEST .* PASS' $(RING_UNIT_BUILD)/cases.log; then \
	  echo "test-ring-unit: a case failed or none ran, log in $(RING_UNIT_BUILD)/cases.log"; \
	  exit 1; \
	fi
