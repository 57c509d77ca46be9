# ============================================================================
# Makefile
# Lint, test, elaboration and model targets
# ============================================================================

include tools/sim.mk

# every testbench folder adds its own targets
include $(wildcard dv/*/tests.mk)

.PHONY: all test clean

all: lint test elab

test: $(TESTS)

clean:
	rm -rf $(BUILD)
