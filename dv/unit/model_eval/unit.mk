# Model evaluator unit test

UNIT_TESTS += test-model_eval

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3
MODEL_EVAL_BUILD := $(BUILD)/model_eval
MODEL_EVAL_FLAGS := --cc --exe --build --assert -O3 -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include --top-module tb_model_eval -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"
MODEL_EVAL_SOURCES := -f rtl/common.f -f rtl/model.f \
  dv/unit/model_eval/tb_model_eval.sv dv/unit/model_eval/tb_main.cpp
MODEL_EVAL_REF := dv/unit/model_eval/model_eval_ref.py
MODEL_EVAL_SHORT := random_segments segment_load switch_continuity stopped_zeros all_streams \
  gain_only_arm relock_jump arm_race

.PHONY: test-model_eval test-model-eval test-model-eval-long model-eval-build

# Build the four-stream testbench, and a one-stream one for the long segments
model-eval-build:
	@mkdir -p $(MODEL_EVAL_BUILD)
	$(VERILATOR) $(MODEL_EVAL_FLAGS) $(MODEL_EVAL_SOURCES) -GNumStreams=4 \
	  -Mdir $(MODEL_EVAL_BUILD)/streams4 -o tb_model_eval
	$(VERILATOR) $(MODEL_EVAL_FLAGS) $(MODEL_EVAL_SOURCES) -GNumStreams=1 \
	  -Mdir $(MODEL_EVAL_BUILD)/streams1 -o tb_model_eval

# Run one case alone when CASE names it, building only the testbench it needs
MODEL_EVAL_RUN_SHORT := $(if $(CASE),$(filter $(CASE),$(MODEL_EVAL_SHORT)),$(MODEL_EVAL_SHORT))
MODEL_EVAL_RUN_LONG := $(if $(CASE),$(filter $(CASE),long_1s),long_1s)

test-model_eval: $(if $(CASE),,model-eval-build)
	@status=0; \
	  if [ -z "$(MODEL_EVAL_RUN_SHORT)$(MODEL_EVAL_RUN_LONG)" ]; then \
	    echo "TEST model_eval_case_$(CASE) FAIL (no such case)"; exit 1; fi; \
	  if [ -n "$(CASE)" ]; then \
	    mkdir -p $(MODEL_EVAL_BUILD); \
	    $(VERILATOR) $(MODEL_EVAL_FLAGS) $(MODEL_EVAL_SOURCES) \
	      -GNumStreams=$(if $(MODEL_EVAL_RUN_SHORT),4,1) \
	      -Mdir $(MODEL_EVAL_BUILD)/streams$(if $(MODEL_EVAL_RUN_SHORT),4,1) -o tb_model_eval || exit 1; \
	  fi; \
	  if [ -n "$(MODEL_EVAL_RUN_SHORT)" ]; then \
	    $(PYTHON) $(MODEL_EVAL_REF) run $(MODEL_EVAL_BUILD)/streams4/tb_model_eval \
	      $(MODEL_EVAL_BUILD) $(MODEL_EVAL_RUN_SHORT) || status=1; fi; \
	  if [ -n "$(MODEL_EVAL_RUN_LONG)" ]; then \
	    $(PYTHON) $(MODEL_EVAL_REF) run $(MODEL_EVAL_BUILD)/streams1/tb_model_eval \
	      $(MODEL_EVAL_BUILD) $(MODEL_EVAL_RUN_LONG) || status=1; fi; \
	  exit $$status

test-model-eval: test-model_eval

# Full 10 s segments of two geometries and both delay limits, about 10 minutes
test-model-eval-long: model-eval-build
	$(PYTHON) $(MODEL_EVAL_REF) run $(MODEL_EVAL_BUILD)/streams1/tb_model_eval \
	  $(MODEL_EVAL_BUILD) long_10s_0 long_10s_1 long_sat_pos long_sat_neg
