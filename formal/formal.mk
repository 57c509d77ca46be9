# ============================================================================
# formal.mk
# Proofs of the window and the allocator
# ============================================================================

# jobs of make formal, which CI runs
FORMAL_JOBS := order order_prove order_kind order_cover \
               alloc_resident alloc_prove alloc alloc_fence alloc_stash alloc_cover

# jobs that take longer than CI allows, each run by its own target
FORMAL_LONG := alloc_race

.PHONY: formal formal-long $(addprefix formal-,$(FORMAL_JOBS) $(FORMAL_LONG))

formal: $(addprefix formal-,$(FORMAL_JOBS))

formal-long: $(addprefix formal-,$(FORMAL_LONG))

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
