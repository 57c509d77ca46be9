# ============================================================================
# coverage.mk
# Line and branch coverage of every test on Verilator
# ============================================================================

# The coverage run builds every test target of the tests.mk files on
# Verilator (CODE_COVERAGE=1, see dv/verilator.mk) under build/coverage,
# merges the coverage of the runs and reports it per unit.

COVERAGE_BUILD  := $(BUILD)/coverage
COVERAGE_JOBS   ?= $(shell nproc)

# Targets left out, each with its reason. The reference model self-test runs
# no RTL, and the two Verilator targets repeat tests that run in the list.
COVERAGE_SKIP   := test-top-model test-top-d4l2-verilator test-sweep_d8_l3_verilator

COVERAGE_TESTS   = $(filter-out $(COVERAGE_SKIP),$(TESTS))

.PHONY: coverage coverage-runs

coverage-runs: $(COVERAGE_TESTS)

# Every run must pass, because a failed run leaves a partial count.
coverage:
	@rm -rf $(COVERAGE_BUILD)
	@mkdir -p $(COVERAGE_BUILD)
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(COVERAGE_JOBS) --output-sync=target \
	  CODE_COVERAGE=1 BUILD=$(COVERAGE_BUILD) VERILATOR_JOBS=2 coverage-runs \
	  > $(COVERAGE_BUILD)/runs.log 2>&1 || status=$$?; \
	grep -E '^(PASS|FAIL|KNOWN) ' $(COVERAGE_BUILD)/runs.log | sed 's/^/  /'; \
	runs=$$(ls $(COVERAGE_BUILD)/test/*/coverage.dat 2>/dev/null | wc -l); \
	if [ "$$runs" -eq 0 ]; then echo "FAIL coverage: no run wrote coverage"; exit 1; fi; \
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/test/*/coverage.dat \
	  > $(COVERAGE_BUILD)/merge.log 2>&1 && \
	verilator_coverage --write-info $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/merged.dat \
	  >> $(COVERAGE_BUILD)/merge.log 2>&1 || { echo "FAIL coverage: merge, see $(COVERAGE_BUILD)/merge.log"; exit 1; }; \
	$(PYTHON) dv/coverage/report.py $(COVERAGE_BUILD)/merged.info \
	  --report $(COVERAGE_BUILD)/report.txt || status=1; \
	$(PYTHON) dv/coverage/cover_points.py $(COVERAGE_BUILD) \
	  --report $(COVERAGE_BUILD)/cover_points.txt || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL coverage: see $(COVERAGE_BUILD)/runs.log"; exit 1; fi
