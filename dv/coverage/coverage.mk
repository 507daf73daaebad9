# Line, branch and cover point coverage

# Line points also give the branch points (if, else and ?: arms). Toggle,
# expression and FSM coverage are left off because they slow the builds most.
COV_VFLAGS := --coverage-line --coverage-user dv/coverage/testbench.vlt
COV_DIR = $(COV_DATA)
COV_REPORT := $(BUILD)/cov_report
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage

# Report on the data the tests left in $(COV_DIR), so run the tests first
coverage:
	@$(PYTHON) dv/coverage/coverage_report.py --data $(COV_DIR) --out $(COV_REPORT) \
	  --build rtl/ebc_default.f --exclusions dv/coverage/exclusions.txt --testbench dv \
	  --tool $(VERILATOR_COVERAGE)
