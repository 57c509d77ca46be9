# ============================================================================
# verilator.mk
# Verilator rules for cocotb and SystemVerilog testbenches
# ============================================================================

# Verilator runs the same cocotb testbenches as the simulator rules of
# tools/sim.mk and shares their result check.

VERILATOR      ?= verilator
VERILATOR_JOBS ?= $(shell nproc)
VERILATOR_OPT  ?= -O1
VERILATOR_SLOW ?= -O0
VERILATOR_SEED ?= $(SEED)

COCOTB_SHARE    = $(eval COCOTB_SHARE := $$(shell $(PYTHON) -m cocotb_tools.config --share))$(COCOTB_SHARE)
COCOTB_LIBS     = $(eval COCOTB_LIBS := $$(shell $(PYTHON) -m cocotb_tools.config --lib-dir))$(COCOTB_LIBS)

# Initial values are drawn at run time (--x-initial unique with
# +verilator+rand+reset+2) from VERILATOR_SEED, in place of the simulator's
# random two-state start. Only the top level is made public, because the
# benches drive and read its ports alone and a fully public model has 70%
# more C++ to compile, and dv/public_signals.vlt opens the few modules whose
# internal signals a bench reads. UNOPTFLAT is waived because the comparator trees keep
# their nodes in one array, which Verilator takes for a loop. The
# elaboration check still refuses real combinational loops. Code that runs
# once at start-up is compiled without optimization, because with coverage
# its largest files take minutes each at -O1.
VERILATOR_FLAGS = --timing --assert --x-assign unique --x-initial unique -Wno-UNOPTFLAT \
  --timescale 1ns/1ps $(CURDIR)/rtl/utm_waivers.vlt $(CURDIR)/dv/public_signals.vlt \
  -MAKEFLAGS "OPT_FAST=$(VERILATOR_OPT) OPT_SLOW=$(VERILATOR_SLOW) OPT_GLOBAL=$(VERILATOR_OPT)"

# ----------------------------------------------------------------------------
# Coverage mode
# ----------------------------------------------------------------------------

# With CODE_COVERAGE=1 every test target of the tests.mk files is built by the
# rules below, with line and user coverage, and writes coverage.dat into its
# run folder. Runs of one toplevel, file list, defines and parameters share
# one model, built once under a lock, so the model key must hold all four.
CODE_COVERAGE  ?=
COVERAGE_FLAGS := --coverage-line --coverage-user

verilator_key = $(subst /,_,$(subst =,-,$(strip $(2) $(basename $(5)) $(6) $(7))))
verilator_obj = $(if $(CODE_COVERAGE),$(BUILD)/model/$(subst $() ,_,$(call verilator_key,$(1),$(2),$(3),$(4),$(5),$(6),$(7))),$(BUILD)/test/$(1)/obj)

# ----------------------------------------------------------------------------
# cocotb testbench on Verilator, with compile-NAME to build it without running
#   $(1) name   $(2) toplevel   $(3) test folder   $(4) test module
#   $(5) file list   $(6) defines (NAME=VALUE ...)   $(7) toplevel parameters
# ----------------------------------------------------------------------------

define cocotb_test_verilator
TESTS += test-$(1)
.PHONY: test-$(1) compile-$(1)
compile-$(1):
	@mkdir -p $(BUILD)/test/$(1) $(call verilator_obj,$(1),$(2),$(3),$(4),$(5),$(6),$(7))
	@cd $(call verilator_obj,$(1),$(2),$(3),$(4),$(5),$(6),$(7)) && flock build.lock sh -c '\
	  if [ -n "$(CODE_COVERAGE)" ] && [ -x Vtop ]; then exit 0; fi; \
	  $(VERILATOR) --cc --exe --build -j $(VERILATOR_JOBS) --vpi --public-depth 1 \
	    $(VERILATOR_FLAGS) $(if $(CODE_COVERAGE),$(COVERAGE_FLAGS)) \
	    --prefix Vtop -o Vtop -Mdir . --top-module $(2) \
	    -F $(call sim_list,$(5)) $(addprefix +define+,$(6)) $(addprefix -G,$(7)) \
	    -LDFLAGS "-Wl,-rpath,$$(COCOTB_LIBS) -L$$(COCOTB_LIBS) -lcocotbvpi_verilator" \
	    $$(COCOTB_SHARE)/lib/verilator/verilator.cpp > build.log 2>&1' \
	  || { echo "FAIL $(1): build, see $(call verilator_obj,$(1),$(2),$(3),$(4),$(5),$(6),$(7))/build.log"; \
	       grep -m 8 -E '%Error|error:' $(call verilator_obj,$(1),$(2),$(3),$(4),$(5),$(6),$(7))/build.log | sed 's/^/  /'; \
	       exit 1; }

test-$(1): compile-$(1)
	@rm -f $(BUILD)/test/$(1)/results.xml $(BUILD)/test/$(1)/sim.rc $(BUILD)/test/$(1)/coverage.dat
	cd $(BUILD)/test/$(1) && \
	  COCOTB_TEST_MODULES=$(4) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(SEED) \
	  COCOTB_RESULTS_FILE=results.xml COCOTB_TRUST_INERTIAL_WRITES=1 \
	  PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) LIBPYTHON_LOC=$$(LIBPYTHON) \
	  GPI_USERS="$$(LIBPYTHON);$$(PYGPI_ENTRY)" \
	  PYTHONPATH=$(CURDIR)/$(3):$(CURDIR)/dv/common:$(CURDIR)/dv/model \
	  $(CURDIR)/$(call verilator_obj,$(1),$(2),$(3),$(4),$(5),$(6),$(7))/Vtop \
	    +verilator+rand+reset+2 +verilator+seed+$$(VERILATOR_SEED) \
	    $(if $(CODE_COVERAGE),+verilator+coverage+file+coverage.dat) \
	    > sim.log 2>&1; echo $$$$? > sim.rc
	@$(PYTHON) $(CURDIR)/tools/check_results.py $(BUILD)/test/$(1)
endef

# ----------------------------------------------------------------------------
# SystemVerilog testbench on Verilator, coverage mode only
#   $(1) name   $(2) top   $(3) file list   $(4) defines
# ----------------------------------------------------------------------------

# The RAM and reset benches were written for the simulator and carry width
# and delay warnings of their own, so warnings do not stop their build here.
# The RTL is linted with every warning by make lint.
define sv_test_verilator
TESTS += test-$(1)
.PHONY: test-$(1) compile-$(1)
compile-$(1):
	@mkdir -p $(BUILD)/test/$(1)/obj
	@$(VERILATOR) --binary -j $(VERILATOR_JOBS) $(VERILATOR_FLAGS) $(COVERAGE_FLAGS) -Wno-fatal \
	    -o Vtop -Mdir $(BUILD)/test/$(1)/obj --top-module $(2) \
	    -F $(call sim_list,$(3)) $(addprefix +define+,$(4)) \
	    > $(BUILD)/test/$(1)/build.log 2>&1 \
	  || { echo "FAIL $(1): build, see $(BUILD)/test/$(1)/build.log"; \
	       grep -m 8 -E '%Error|error:' $(BUILD)/test/$(1)/build.log | sed 's/^/  /'; exit 1; }

test-$(1): compile-$(1)
	@rm -f $(BUILD)/test/$(1)/sim.rc $(BUILD)/test/$(1)/coverage.dat
	cd $(BUILD)/test/$(1) && obj/Vtop +verilator+rand+reset+2 +verilator+seed+$(VERILATOR_SEED) \
	  +verilator+coverage+file+coverage.dat > sim.log 2>&1; echo $$$$? > sim.rc
	@$(PYTHON) $(CURDIR)/tools/check_results.py $(BUILD)/test/$(1)
endef

# In coverage mode the simulator rules of tools/sim.mk are replaced, so that
# every tests.mk file builds its targets on Verilator unchanged.
ifneq ($(CODE_COVERAGE),)
cocotb_test = $(cocotb_test_verilator)
sv_test     = $(sv_test_verilator)
endif
