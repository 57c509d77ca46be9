# ============================================================================
# model.mk
# Protocol model checking of window and leaf cache
# ============================================================================

RUMUR         ?= rumur
MODEL_CC      ?= gcc
MODEL_TIMEOUT ?= 300
BUILD         ?= build
MODEL_BUILD    = $(BUILD)/model
MODELS         = utm_message utm_pipeline

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# A verifier that times out, crashes or reports an error fails the target.
$(addprefix model-,$(MODELS)): model-%: model/%.m
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found"; exit 1; }
	@command -v $(MODEL_CC) >/dev/null || { echo "model: $(MODEL_CC) not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --deadlock-detection off --output $(MODEL_BUILD)/$*.c $<
	$(MODEL_CC) -std=c11 -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; \
	  status=$$?; \
	  echo "$*: exit $$status after $$(( $$(date +%s) - start )) s"; \
	  grep -A2 "^State Space Explored" $(MODEL_BUILD)/$*.log | tail -n 1; \
	  test $$status -eq 0 && grep -q "No error found" $(MODEL_BUILD)/$*.log \
	    || { grep -m 3 -i "failed\|error" $(MODEL_BUILD)/$*.log; exit 1; }
