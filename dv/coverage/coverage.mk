# ============================================================================
# coverage.mk
# Line and branch coverage on Verilator, cover points of every run
# ============================================================================

# The coverage run builds the targets of its list on Verilator
# (CODE_COVERAGE=1, see dv/verilator.mk) under build/coverage, merges the
# coverage of the runs and reports it per unit. These runs are the CI's only
# runs of their cases, and the simulator takes the rest (dv/suites.mk).

COVERAGE_BUILD  := $(BUILD)/coverage
COVERAGE_JOBS   ?= $(shell nproc)

# Under a make with -j (make ci) the runs take the job slots of that make,
# and COVERAGE_JOBS only applies to a call without -j
COVERAGE_MAKE_JOBS = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j $(COVERAGE_JOBS))

# Every unit bench runs at its smallest geometry and at the geometry of its
# mutant runs, and the RAM benches on the register model and on the tiled
# macro models. The other unit geometries run on the simulator, because each
# adds a model build. The leaf cache also runs at D = 32, the smallest D at
# which a block is written back in several data beats. The window benches
# run at the smallest geometry only, because the window holds 74 entries at
# every geometry and a window model, with one coverage point set per pair of
# entries, takes about 13 minutes of processor time to build. The reference
# model self-test runs no RTL.
COVERAGE_UNITS := \
  alloc_d4_l2 alloc_d8_l3 alloc_d32_l4 \
  axim_d4 axim_d32 \
  csr_p1_o1 csr_p8_o64 csr_ingress_p3_o5 \
  evq_d4_o1 evq_d8_o5 \
  ingress_p1_o1 ingress_p8_o64 \
  lcache_d4_c4 lcache_d8_c4 lcache_d32_c64 \
  lcache_random_d4_c4 lcache_random_d8_c4 \
  level_d4_l2_1 level_d8_l4_3 \
  level_random_d4_l2_1 level_random_d8_l4_3 \
  order_d4_l2 order_random_d4_l2 \
  root_d4_l2 root_d8_l4 \
  sweep_d4_l2 sweep_d8_l4 sweep_measure_d8_l4 \
  ram_1rw_w8_d16 ram_1r1w_w8_d4 ram_1rw_w300_d100_tiled ram_1r1w_w100_d200_tiled \
  reset_sync_2

# Top-level cases run under coverage, as target:Case|Case. On Verilator
# with coverage a case takes about 2.5 times its time on the simulator, and
# each top-level build adds a model of several minutes, so the coverage run
# takes the functional cases of the smallest build, d4l2, and every other
# top-level case runs on the simulator (test plan, section 7.1). The unit
# benches and these cases hit every line and branch in the last full run.
# The longest runs come first.
COVERAGE_TOP := \
  top-d4l2:Statuses|StaleAfterReuse|FullOccupancy|TickWrap|FailedInserts|RandomTraffic \
  top-d4l2-hot:HotReset \
  top-d4l2-expiry:StartIntoParkedExpire|FlushParkedExpire|ResetParkedExpires|BurstMisses \
  top-d4l2-faults:NowWriteInFlight|FlushExpiryRace

coverage_target = $(word 1,$(subst :, ,$(1)))
coverage_cases  = $(subst |, ,$(word 2,$(subst :, ,$(1))))

# cases of each top-level target that the coverage run takes, which the
# simulator's share of the CI leaves out (dv/suites.mk)
$(foreach case,$(COVERAGE_TOP),$(eval COVERAGE_CASES_$(call coverage_target,$(case)) := $(call coverage_cases,$(case))))

# The window and top-level runs, whose models take longest to build, run in
# a make of their own beside the unit runs, and both makes share the job
# slots. A parallel make starts a goal whose model has been built only when
# its walk through the goal list comes back to it, and in one make with the
# unit goals the window model sat built for 330 seconds before its runs
# started. A make of a few goals comes back to them at once.
COVERAGE_TOP_RUNS := $(foreach case,$(COVERAGE_TOP),$(call coverage_target,$(case)))
COVERAGE_LONG     := order_random_d4_l2 order_d4_l2 $(COVERAGE_TOP_RUNS)
COVERAGE_SHORT    := $(filter-out $(COVERAGE_LONG),$(COVERAGE_UNITS))

.PHONY: coverage coverage-runs coverage-long coverage-short coverage-long-runs coverage-short-runs

coverage-runs: coverage-long coverage-short

# the run-time library is shared, so it is built before both makes start
coverage-long coverage-short: $(VERILATOR_RUNTIME)/Vtop
	@$(MAKE) --no-print-directory -k $@-runs

coverage-long-runs: $(addprefix test-,$(COVERAGE_LONG))
coverage-short-runs: $(addprefix test-,$(COVERAGE_SHORT))

# Every run must pass, because a failed run leaves a partial count. The
# runs' own verdicts are printed as they are, so that each counts as a test.
coverage-lines:
	@rm -rf $(COVERAGE_BUILD)
	@mkdir -p $(COVERAGE_BUILD)
	@status=0; \
	$(MAKE) --no-print-directory -k $(COVERAGE_MAKE_JOBS) --output-sync=target \
	  CODE_COVERAGE=1 BUILD=$(COVERAGE_BUILD) coverage-runs \
	  > $(COVERAGE_BUILD)/runs.log 2>&1 || status=$$?; \
	grep -E '^(PASS|FAIL|KNOWN) ' $(COVERAGE_BUILD)/runs.log; \
	runs=$$(ls $(COVERAGE_BUILD)/test/*/coverage.dat 2>/dev/null | wc -l); \
	if [ "$$runs" -eq 0 ]; then echo "FAIL coverage: no run wrote coverage"; exit 1; fi; \
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/test/*/coverage.dat \
	  > $(COVERAGE_BUILD)/merge.log 2>&1 && \
	verilator_coverage --write-info $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/merged.dat \
	  >> $(COVERAGE_BUILD)/merge.log 2>&1 || { echo "FAIL coverage: merge, see $(COVERAGE_BUILD)/merge.log"; exit 1; }; \
	$(PYTHON) dv/coverage/report.py $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/merged.dat \
	  --report $(COVERAGE_BUILD)/report.txt || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL coverage: see $(COVERAGE_BUILD)/runs.log"; exit 1; fi

# The cover points of the top-level bench are sampled by every top-level run,
# on Verilator and on the simulator, so they are added up once both shares
# of the CI have run.
coverage-points: coverage-lines ci-test-long ci-test
	@$(PYTHON) dv/coverage/cover_points.py $(COVERAGE_BUILD) --runs $(BUILD) \
	  --report $(COVERAGE_BUILD)/cover_points.txt

.PHONY: coverage-lines coverage-points

coverage:
	@$(MAKE) --no-print-directory SUITE=ci coverage-points
