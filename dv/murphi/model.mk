# Murphi protocol models

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
MODEL_BUILD := $(BUILD)/murphi
MODEL_NAMES := ring_msg ring_pipe ring_lock

.PHONY: model $(addprefix model-,$(MODEL_NAMES))

# Run every model, then fail if any found an error or did not finish
model:
	@status=0; for name in $(MODEL_NAMES); do \
	  $(MAKE) --no-print-directory model-$$name || status=1; \
	done; exit $$status

$(MODEL_BUILD)/ring_msg.m $(MODEL_BUILD)/ring_pipe.m: $(MODEL_BUILD)/%.m: dv/murphi/%.m
	@mkdir -p $(MODEL_BUILD)
	cp $< $@

# Derive the restart model from the pipeline model, and fail if the setting
# was not found
$(MODEL_BUILD)/ring_lock.m: dv/murphi/ring_pipe.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  FROM_RESET: false;/  FROM_RESET: true;/' $< > $@
	grep -q '^  FROM_RESET: true;' $@

$(addprefix $(MODEL_BUILD)/,$(MODEL_NAMES)): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.m
	$(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection stuck --output $@.c $<
	$(MODEL_CC) -O2 -mcx16 -o $@ $@.c -lpthread

$(addprefix model-,$(MODEL_NAMES)): model-%: $(MODEL_BUILD)/%
	@echo "model: running $* with $(MODEL_THREADS) threads, limit $(MODEL_TIMEOUT) s"
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/$*.log 2>&1; rc=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	grep -E 'states, .* rules fired' $(MODEL_BUILD)/$*.log | sed 's/^[[:space:]]*/model: /'; \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  echo "TEST model_$* PASS ($$elapsed s)"; \
	else \
	  [ $$rc -eq 124 ] && echo "model: $* did not finish in $(MODEL_TIMEOUT) s"; \
	  grep -m1 -E 'Assertion failed|invariant .* failed|deadlock' $(MODEL_BUILD)/$*.log | sed 's/^[[:space:]]*/model: /'; \
	  echo "model: trace in $(MODEL_BUILD)/$*.log"; \
	  echo "TEST model_$* FAIL ($$elapsed s)"; exit 1; \
	fi
