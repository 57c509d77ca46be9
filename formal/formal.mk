# ============================================================================
# formal.mk
# Proofs of the window, the allocator and the leaf cache's notice rate
# ============================================================================

# jobs of make formal, which CI runs
FORMAL_JOBS := order order_prove order_kind order_cover \
               alloc_resident alloc_prove alloc alloc_fence alloc_stash \
               alloc_stash_fence alloc_stash_order alloc_stash_head \
               alloc_stash_slots alloc_progress lcache_rate

# jobs that take longer than CI allows, each run by its own target
FORMAL_LONG := alloc_count alloc_race

# Bounded jobs whose assertion is the negation of a cover, so they pass only
# when the assertion fails and its trace reaches the case.
FORMAL_REACH := alloc_reach_heap alloc_reach_stash alloc_reach_fence_take

.PHONY: formal formal-long formal-reach
.PHONY: $(addprefix formal-,$(FORMAL_JOBS) $(FORMAL_LONG) $(FORMAL_REACH))

formal: $(addprefix formal-,$(FORMAL_JOBS))

formal-long: $(addprefix formal-,$(FORMAL_LONG))

formal-reach: $(addprefix formal-,$(FORMAL_REACH))

# A job passes only on DONE (PASS). A time-out, an undecided proof, an
# unreached cover or a crash fails it.
$(addprefix formal-,$(FORMAL_JOBS) $(FORMAL_LONG)): formal-%:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$*
	@start=$$(date +%s); \
	if (cd formal && sby -f $*.sby -d $(CURDIR)/$(BUILD)/formal/$*) > $(BUILD)/formal/$*.log 2>&1 \
	    && grep -q "DONE (PASS" $(BUILD)/formal/$*.log; then \
	  echo "PASS formal-$* ($$(( $$(date +%s) - start )) s)"; \
	else \
	  echo "FAIL formal-$*: see $(BUILD)/formal/$*.log"; \
	  grep -m 4 -E "failed assertion|unreached cover|ERROR|DONE" $(BUILD)/formal/$*.log | sed 's/^/  /'; \
	  exit 1; \
	fi

$(addprefix formal-,$(FORMAL_REACH)): formal-%:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$*
	@start=$$(date +%s); \
	(cd formal && sby -f $*.sby -d $(CURDIR)/$(BUILD)/formal/$*) > $(BUILD)/formal/$*.log 2>&1; \
	if grep -q "DONE (FAIL" $(BUILD)/formal/$*.log \
	    && grep -q "failed assertion.*u_props.r_" $(BUILD)/formal/$*.log; then \
	  echo "PASS formal-$* ($$(( $$(date +%s) - start )) s): reached in" \
	    "$$(grep -m 1 -oE 'frame [0-9]+' $(BUILD)/formal/$*.log)"; \
	else \
	  echo "FAIL formal-$*: case not reached, see $(BUILD)/formal/$*.log"; \
	  exit 1; \
	fi
