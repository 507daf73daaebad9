# Model evaluator unit test

UNIT_TESTS += test-model_eval

MODEL_EVAL_BUILD := $(BUILD)/model_eval
MODEL_EVAL_FLAGS := --cc --exe --assert -O3 -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
  -f rtl/common.f -f rtl/model.f dv/unit/model_eval/tb_model_eval.sv dv/unit/model_eval/tb_main.cpp
MODEL_EVAL_REF := dv/unit/model_eval/model_eval_ref.py
MODEL_EVAL_SHORT := random_segments segment_load switch_continuity stopped_zeros all_streams \
  gain_only_arm relock_jump arm_race
MODEL_EVAL_LONG := long_10s_0 long_10s_1 long_sat_pos long_sat_neg

.PHONY: test-model_eval test-model-eval test-model-eval-long model-eval-build \
  $(addprefix test-model_eval-,$(MODEL_EVAL_SHORT) long_1s $(MODEL_EVAL_LONG))

# Build the four-stream testbench, and a one-stream one for the long segments
$(MODEL_EVAL_BUILD)/streams%/tb_model_eval: $(SIM_DEPS) $(wildcard dv/unit/model_eval/*.sv dv/unit/model_eval/*.cpp)
	$(call verilate,$@,tb_model_eval,$(MODEL_EVAL_FLAGS) -GNumStreams=$*,OPT_FAST=-O2 OPT_SLOW=-O1)

model-eval-build: $(MODEL_EVAL_BUILD)/streams4/tb_model_eval $(MODEL_EVAL_BUILD)/streams1/tb_model_eval

test-model_eval: $(addprefix test-model_eval-,$(or $(CASE),$(MODEL_EVAL_SHORT) long_1s))
test-model-eval: test-model_eval

# Run one case against the Python model, the short ones on four streams
$(addprefix test-model_eval-,$(MODEL_EVAL_SHORT)): test-model_eval-%: $(MODEL_EVAL_BUILD)/streams4/tb_model_eval.cov_sim
	@$(PYTHON) $(MODEL_EVAL_REF) run $< $(MODEL_EVAL_BUILD) $*

$(addprefix test-model_eval-,long_1s $(MODEL_EVAL_LONG)): test-model_eval-%: $(MODEL_EVAL_BUILD)/streams1/tb_model_eval.cov_sim
	@$(PYTHON) $(MODEL_EVAL_REF) run $< $(MODEL_EVAL_BUILD) $*

# Full 10 s segments of two geometries and both delay limits, outside CI
test-model-eval-long: $(addprefix test-model_eval-,$(MODEL_EVAL_LONG))
