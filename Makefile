# ============================================================================
# Makefile
# Lint, test, elaboration, coverage and proof targets
# ============================================================================

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

# The builds come ahead of the includes, because their rules expand TOP in
# target and variable names when they are read.

TOP          := utm_top
BUILDS       := default measure pnr d4l2 d64l3 p1o1
MACRO_MODELS := dv/ram/macros/macros.f
WAIVERS      := rtl/utm_waivers.vlt
CHECKERS     := rtl/utm_checkers.f

include tools/sim.mk
include dv/verilator.mk
include dv/suites.mk
include tools/synth.mk

# every testbench folder adds its own targets
include $(wildcard dv/*/tests.mk)

# the protocol models, the proofs and the coverage run add their own targets
-include model/model.mk
include formal/formal.mk
include dv/coverage/coverage.mk

# run CMD, keep its log in LOG and print PASS or FAIL with the first errors
#   $(1) check name   $(2) log   $(3) command
define checked
@mkdir -p $(dir $(2))
@if $(3) > $(2) 2>&1; then \
  echo "PASS $(1)"; \
else \
  echo "FAIL $(1): see $(2)"; \
  grep -m 8 -iE 'error|warning' $(2) | sed 's/^/  /'; \
  exit 1; \
fi
endef

.PHONY: all ci ci-checks lint test elab model clean

all: lint test elab

# ----------------------------------------------------------------------------
# CI: every check under one make
# ----------------------------------------------------------------------------

# The checks share one set of job slots and run side by side, so that the
# short jobs of one check fill the slots that the long jobs of another leave
# free. Make starts prerequisites in list order and waits for a free slot at
# each, so the longest chains go first: the coverage run, whose window and
# top-level models take longest to build, the proofs, the top-level tests
# that took over about 100 seconds in the last full run, longest first, and
# the mutants. The short tests, lint and elaboration fill the end, and the
# cover points are added up when both shares of the tests have run.
CI_CHECKS     := lint test elab coverage formal mutants
CI_ORDER      := coverage-lines formal ci-test-long mutants ci-test lint elab coverage-points
CI_LONG_TESTS := test-top-measure-flush test-top-measure-prefetch test-top-d4l2-generation \
                 test-top-measure-expiry-review test-top-measure-expiry test-top-measure-sweep \
                 test-top-measure-hot test-top-measure-faults test-top-measure-burst \
                 test-top-measure-random test-top-measure-latency test-top-default-hot \
                 test-top-measure-group test-top-measure-held test-top-d64l3-sweep \
                 test-top-default-sweep test-top-measure-perf test-top-measure-reset \
                 test-top-measure-models \
                 test-top-measure-fences-ahead test-top-measure-gate

# The simulator's share of the CI: every unit target that the coverage run
# leaves out, and every top-level target with a case left for it
CI_TESTS      = $(filter-out $(addprefix test-,$(COVERAGE_UNITS)) $(TOP_TESTS),$(TESTS)) \
                $(foreach test,$(TOP_TESTS),$(if $(call ci_cases,$(test:test-%=%)),$(test)))

# Under make ci every recipe line is timed into CI_TIMES, sub-makes included
CI_TIMES ?=
ifneq ($(CI_TIMES),)
SHELL       := $(CURDIR)/.ci/timed_shell
.SHELLFLAGS  = $(CI_TIMES) $(BUILD):$@ -c
endif

ci:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/ci_times.log
	@status=0; \
	$(MAKE) --no-print-directory -k SUITE=ci CI_TIMES=$(abspath $(BUILD))/ci_times.log ci-checks || status=1; \
	$(PYTHON) .ci/times.py $(BUILD)/ci_times.log --build $(BUILD) --checks "$(CI_CHECKS)" \
	  --targets $(BUILD)/ci_targets.txt > $(BUILD)/ci_times.txt || status=1; \
	cat $(BUILD)/ci_times.txt; \
	exit $$status

ci-checks: $(CI_ORDER)

.PHONY: ci-test-long ci-test
ci-test-long: $(filter $(CI_LONG_TESTS),$(CI_TESTS))
ci-test: $(CI_TESTS)

# The simulator's share of the CI, alone
test:
	@$(MAKE) --no-print-directory SUITE=ci ci-test

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Regression: what the CI leaves out
# ----------------------------------------------------------------------------

# Every case of every target at full size on the simulator at seed 1, the
# random targets again at each seed of REGRESS_SEEDS, the timeliness
# measurement among them, the long proofs, the deep covers and the
# gate-level tests. Each seed has a build folder of its own.
REGRESS_BUILD  := $(BUILD)/regress
REGRESS_SEEDS  := 2 3
REGRESS_RANDOM := test-top-measure-random test-top-measure-timeliness test-top-measure-expiry-random \
                  test-top-d4l2 test-top-d4l2-expiry test-top-default-expiry test-top-d64l3-expiry \
                  test-top-p1o1 test-top-p1o1-expiry test-top-pnr-expiry \
                  test-top-measure-hot test-top-d4l2-hot test-top-default-hot \
                  $(filter test-top-%-prefetch-random,$(TESTS)) \
                  $(filter test-lcache_random_% test-level_random_% test-order_random_%,$(TESTS))
REGRESS_CHECKS := regress-seed-1 $(addprefix regress-seed-,$(REGRESS_SEEDS)) \
                  formal-long formal-reach test-gates-statuses test-gates-reset

.PHONY: regress regress-seed-%

regress:
	@mkdir -p $(REGRESS_BUILD)
	@{ $(MAKE) --no-print-directory -k $(REGRESS_CHECKS); echo $$? > $(REGRESS_BUILD)/make.rc; } 2>&1 \
	  | tee $(REGRESS_BUILD)/regress.log
	@passed=$$(grep -c '^PASS ' $(REGRESS_BUILD)/regress.log); \
	failed=$$(grep -c '^FAIL ' $(REGRESS_BUILD)/regress.log); \
	known=$$(grep -c '^KNOWN ' $(REGRESS_BUILD)/regress.log); \
	echo "regress: $$passed passed, $$failed failed, $$known known failures"; \
	[ "$$failed" -eq 0 ] && [ "$$(cat $(REGRESS_BUILD)/make.rc)" -eq 0 ]

regress-seed-1:
	@$(MAKE) --no-print-directory -k UTM_FULL=1 SEED=1 BUILD=$(REGRESS_BUILD)/seed-1 $(TESTS)

regress-seed-%:
	@$(MAKE) --no-print-directory -k UTM_FULL=1 SEED=$* BUILD=$(REGRESS_BUILD)/seed-$* $(REGRESS_RANDOM)

# ----------------------------------------------------------------------------
# Lint: every shipped build, and the default build on the macro models
# ----------------------------------------------------------------------------

LINT_CHECKS := $(addprefix lint-,$(BUILDS)) lint-default-macros

.PHONY: lint $(LINT_CHECKS)

lint: $(LINT_CHECKS)

$(addprefix lint-,$(BUILDS)): lint-%:
	$(call checked,lint-$*-verilator,$(BUILD)/lint/$*-verilator.log,\
	  verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) -F rtl/build_$*.f -F $(CHECKERS))
	$(call checked,lint-$*-slang,$(BUILD)/lint/$*-slang.log,\
	  slang -q -Werror --top $(TOP) -F rtl/build_$*.f -F $(CHECKERS))

lint-default-macros:
	$(call checked,lint-default-macros-verilator,$(BUILD)/lint/default-macros-verilator.log,\
	  verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) +define+UTM_ASAP7_MACROS \
	    -F rtl/build_default.f -F $(CHECKERS) -F $(MACRO_MODELS))
	$(call checked,lint-default-macros-slang,$(BUILD)/lint/default-macros-slang.log,\
	  slang -q -Werror --top $(TOP) +define+UTM_ASAP7_MACROS \
	    -F rtl/build_default.f -F $(CHECKERS) -F $(MACRO_MODELS))

# ----------------------------------------------------------------------------
# Elaboration for synthesis: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------

ELAB_CHECKS := $(addprefix elab-,$(BUILDS)) elab-default-macros

.PHONY: elab $(ELAB_CHECKS)

elab: $(ELAB_CHECKS)

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call checked,elab-$*,$(BUILD)/elab/$*.log,$(call synth_lint,rtl/build_$*.f))

elab-default-macros:
	$(call checked,elab-default-macros,$(BUILD)/elab/default-macros.log,\
	  $(call synth_lint_macros,rtl/build_default.f,$(MACRO_MODELS)))

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------

ifeq ($(wildcard model/model.mk),)
model:
	@echo "FAIL model: model/model.mk is missing"
	@exit 1
endif

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults in a copy of the RTL
# ----------------------------------------------------------------------------

.PHONY: mutants

# The wall-clock limit only guards against a hung simulator. A fault counts
# as caught when its test fails or its own cycle watchdog fires, and under a
# full CI load a stuck mutant can take many minutes to reach that watchdog.
MUTANT_WALL ?= 1800

# Each mutant is a target of its own, so that under make ci the mutants take
# job slots like every other run. Without -j they run on every core.
MUTANT_MAKE_JOBS = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j $(shell nproc))
# In the last full run the window mutants took 180 seconds on average and up
# to 612, and the leaf cache and ingress mutants up to 216 and 146, against
# at most 69 for the others, so these three are started first
MUTANT_FIRST     := test-order_d8_l3 test-lcache_d8_c4 test-ingress_p8_o64
MUTANT_IDS       = $(shell $(PYTHON) dv/mutants/mutate.py list | \
                     awk -v first="$(MUTANT_FIRST)" \
                       'BEGIN { count = split(first, names, " "); for (i = 1; i <= count; i++) rank[names[i]] = i } \
                        /[(]enabled[)]$$/ { print (($$4 in rank) ? rank[$$4] : count + 1), NR, $$1 }' | \
                     sort -n -k1,1 -k2,2 | awk '{ print $$3 }')

.PHONY: mutants-table

mutants:
	@$(MAKE) --no-print-directory -k $(MUTANT_MAKE_JOBS) mutants-table $(addprefix mutant-,$(MUTANT_IDS))

mutants-table:
	@$(PYTHON) dv/mutants/mutate.py check

mutant-%:
	@$(PYTHON) dv/mutants/mutate.py run --ids $* --jobs 1 --wall-seconds $(MUTANT_WALL)
