# ============================================================================
# suites.mk
# Test cases of make ci and of make regress
# ============================================================================

# make ci runs every case once: the cases of the coverage list on Verilator
# with coverage (dv/coverage/coverage.mk), and the others on the simulator at
# their CI sizes. make regress runs every case of every target on the
# simulator at full size (UTM_FULL=1), the random targets at more seeds, the
# timeliness measurement, the long proofs and the gate-level tests. A target
# run by name alone runs all of its cases.
SUITE ?=

# UTM_FULL=1 runs the long sizes of the top-level cases
export UTM_FULL

# ----------------------------------------------------------------------------
# Cases left to make regress
# ----------------------------------------------------------------------------

# Top-level cases, as target:Case|Case, while every unit bench runs in CI.
# The timeliness measurement takes about 26 minutes a seed. The case of seed
# 13 is a known failure whose seed is fixed by its target, and
# RandomBackpressure runs in CI at seed 1.
REGRESS_TOP := \
  top-measure-timeliness:Timeliness \
  top-measure-backpressure-13:RandomBackpressure

$(foreach case,$(REGRESS_TOP),$(eval REGRESS_CASES_$(word 1,$(subst :, ,$(case))) := \
  $(subst |, ,$(word 2,$(subst :, ,$(case))))))

# ----------------------------------------------------------------------------
# Cases of a top-level target in the running suite
# ----------------------------------------------------------------------------

# in a CI run on the simulator: the target's cases less those of the
# coverage run and of make regress
ci_cases = $(filter-out $(COVERAGE_CASES_$(1)) $(REGRESS_CASES_$(1)),$(TOP_CASES_$(1)))

# The filter names whole cases, because cocotb searches each pattern in the
# full test name and WritebackError would also take ClearAheadOfWritebackError.
#   $(1) target name without test-
suite_cases  = $(if $(CODE_COVERAGE),$(COVERAGE_CASES_$(1)),$(if $(filter ci,$(SUITE)),$(call ci_cases,$(1)),$(TOP_CASES_$(1))))
suite_filter = \.($(subst $(space),|,$(strip $(call suite_cases,$(1)))))$$
