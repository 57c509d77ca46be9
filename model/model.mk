# ============================================================================
# model.mk
# Protocol model checking of window and leaf cache
# ============================================================================

RUMUR         ?= rumur
MODEL_CC      ?= gcc
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 4
BUILD         ?= build
MODEL_BUILD    = $(BUILD)/model
MODELS         = utm_message utm_message_b2b utm_pipeline utm_pipeline_priority \
                 utm_pipeline_holds

# The back-to-back instance is the message model under the window's issue
# rules W1 to W3, cut to three operations and no prefetch to keep it inside
# the time limit
MODEL_SOURCE_utm_message_b2b   = utm_message
MODEL_CONSTANTS_utm_message_b2b = ISSUE_OLDEST=false RETRY_SHADOW=true CHANNEL=8 \
                                  CLEAR_AFTER_RESULTS=true OPS=3 PREFETCHES=0

# The priority instance is the pipeline model with one MSHR for both blocks,
# the smallest size at which an EXPIRE waits for an MSHR, and one command to
# keep it inside the time limit
MODEL_SOURCE_utm_pipeline_priority   = utm_pipeline
MODEL_CONSTANTS_utm_pipeline_priority = MSHRS=1 MSHR_HELD=0 PREFETCHES=1 OPS=1

# The holds instance is the pipeline model with an MSHR for each block and a
# prefetch of each, so that two holds of different listed deadlines are open
# at once, and one command to keep it inside the time limit
MODEL_SOURCE_utm_pipeline_holds   = utm_pipeline
MODEL_CONSTANTS_utm_pipeline_holds = MSHRS=2 MSHR_HELD=1 PREFETCHES=2 OPS=1

# MODEL_SET="SHADOW=0 GATE_LAG=1" rewrites constants of a model before it is
# translated, to rerun a counterexample with one decision switched off.
MODEL_SET     ?=
model_source   = model/$(or $(MODEL_SOURCE_$(1)),$(1)).m
model_settings = $(MODEL_CONSTANTS_$(1)) $(MODEL_SET)
model_sed      = $(foreach setting,$(call model_settings,$(1)),-e 's/^\(  $(firstword $(subst =, ,$(setting))) *: \).*;/\1$(lastword $(subst =, ,$(setting)));/')

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# A verifier that times out, crashes or reports an error fails the target.
$(addprefix model-,$(MODELS)): model-%: $(wildcard model/*.m)
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found"; exit 1; }
	@command -v $(MODEL_CC) >/dev/null || { echo "model: $(MODEL_CC) not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	sed $(call model_sed,$*) -e '' $(call model_source,$*) > $(MODEL_BUILD)/$*.m
	@for setting in $(call model_settings,$*); do \
	  name=$${setting%%=*}; \
	  grep -q "^  $$name *: $${setting#*=};" $(MODEL_BUILD)/$*.m \
	    || { echo "model: $$name is not a constant of $*"; exit 1; }; \
	done
	$(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection off \
	  --output $(MODEL_BUILD)/$*.c $(MODEL_BUILD)/$*.m
	$(MODEL_CC) -std=c11 -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; \
	  status=$$?; \
	  echo "$*: exit $$status after $$(( $$(date +%s) - start )) s"; \
	  grep -A2 "^State Space Explored" $(MODEL_BUILD)/$*.log | tail -n 1; \
	  test $$status -eq 0 && grep -q "No error found" $(MODEL_BUILD)/$*.log \
	    || { grep -m 3 -i "failed\|error" $(MODEL_BUILD)/$*.log; exit 1; }
