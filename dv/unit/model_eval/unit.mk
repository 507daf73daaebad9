# Model evaluator unit test

UNIT_TESTS += test-model_eval

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3
MODEL_EVAL_BUILD := $(BUILD)/model_eval
MODEL_EVAL_FLAGS := --cc --exe --build --assert -O3 -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include --top-module tb_model_eval -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" $(COV_VFLAGS)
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

test-model_eval: model-eval-build
	@status=0; \
	  $(PYTHON) $(MODEL_EVAL_REF) run $(MODEL_EVAL_BUILD)/streams4/tb_model_eval \
	    $(MODEL_EVAL_BUILD) $(MODEL_EVAL_SHORT) || status=1; \
	  $(PYTHON) $(MODEL_EVAL_REF) run $(MODEL_EVAL_BUILD)/streams1/tb_model_eval \
	    $(MODEL_EVAL_BUILD) long_1s || status=1; \
	  exit $$status

test-model-eval: test-model_eval

# Full 10 s segments of two geometries and both delay limits, about 10 minutes
test-model-eval-long: model-eval-build
	$(PYTHON) $(MODEL_EVAL_REF) run $(MODEL_EVAL_BUILD)/streams1/tb_model_eval \
	  $(MODEL_EVAL_BUILD) long_10s_0 long_10s_1 long_sat_pos long_sat_neg
