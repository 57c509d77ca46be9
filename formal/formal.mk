# ============================================================================
# formal.mk
# Proofs of the window and the allocator
# ============================================================================

FORMAL_JOBS := order alloc_resident order_prove alloc_prove alloc alloc_fence

.PHONY: formal $(addprefix formal-,$(FORMAL_JOBS))

formal: $(addprefix formal-,$(FORMAL_JOBS))

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$*
	@if (cd formal && sby -f $*.sby -d $(CURDIR)/$(BUILD)/formal/$*) > $(BUILD)/formal/$*.log 2>&1 \
	    && grep -q "DONE (PASS" $(BUILD)/formal/$*.log; then \
	  echo "PASS formal-$*"; \
	else \
	  echo "FAIL formal-$*: see $(BUILD)/formal/$*.log"; \
	  grep -m 4 -E "failed assertion|ERROR" $(BUILD)/formal/$*.log | sed 's/^/  /'; \
	  exit 1; \
	fi
