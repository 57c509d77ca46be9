# ============================================================================
# verilator.mk
# Verilator rules for cocotb and SystemVerilog testbenches
# ============================================================================

# Verilator runs the same cocotb testbenches as the simulator rules of
# tools/sim.mk and shares their result check.

VERILATOR      ?= verilator
VERILATOR_OPT  ?= -O1 --param=max-combine-insns=2
VERILATOR_SLOW ?= -O0
VERILATOR_SEED ?= $(SEED)

COCOTB_SHARE    = $(eval COCOTB_SHARE := $$(shell $(PYTHON) -m cocotb_tools.config --share))$(COCOTB_SHARE)
COCOTB_LIBS     = $(eval COCOTB_LIBS := $$(shell $(PYTHON) -m cocotb_tools.config --lib-dir))$(COCOTB_LIBS)

# Initial values are drawn at run time (--x-initial unique with
# +verilator+rand+reset+2) from VERILATOR_SEED, in place of the simulator's
# random two-state start. Only the top level is made public, because the
# benches drive and read its ports alone and a fully public model has 70%
# more C++ to compile, and dv/public_signals.vlt opens the few modules whose
# internal signals a bench reads. UNOPTFLAT is waived because the comparator
# trees keep their nodes in one array, which Verilator takes for a loop. The
# elaboration check still refuses real combinational loops.
VERILATOR_FLAGS = --timing --assert --x-assign unique --x-initial unique -Wno-UNOPTFLAT \
  --timescale 1ns/1ps $(CURDIR)/rtl/utm_waivers.vlt $(CURDIR)/dv/public_signals.vlt

# The C++ of a cocotb model is compiled file by file by a sub-make that takes
# its jobs from this make, so models and runs share one job limit. Verilator
# would otherwise group the files into one unit per build job, and gcc takes
# over ten minutes on each such unit of the top level. Code that runs once at
# start-up is compiled without optimization, because its largest files hold
# the random reset of every register and gain nothing from it.
#
# gcc spends nearly all of an -O1 compile of the model's large files in its
# instruction combiner, so the combiner is held to pairs of instructions, its
# limit at -Og. On one 1.6 MB file of the measurement model under coverage
# this took the compile from 145 s to 40 to 51 s of processor time and its
# memory from 2.4 GB to 0.85 GB. On a 1.1 MB file of the window model it made
# no gain (8 s against 9.5 s). A top-level model spends about 90% of its run
# time in the model's own code; the run time of a top-level run with and
# without the limit was not compared.
VERILATOR_MAKE = OPT_FAST="$(VERILATOR_OPT)" OPT_SLOW="$(VERILATOR_SLOW)" OPT_GLOBAL="$(VERILATOR_OPT)"

# ----------------------------------------------------------------------------
# Coverage mode
# ----------------------------------------------------------------------------

# With CODE_COVERAGE=1 every test target of the tests.mk files is built by the
# rules below, with line and user coverage, and writes coverage.dat into its
# run folder. Runs of one toplevel, file list, defines and parameters share
# one model, so the model key must hold all four. Top-level models also take
# dv/coverage/top.vlt (see there).
#
# Verilator checks unique and priority case from time 0, on the random
# values that the registers hold before the reset reaches them, and stopped
# lcache_random_d8_c4 at time 0 on a unique case of utm_lcache_exec.sv. The
# check is turned off in coverage mode only. The simulator runs keep it, those
# of make test for the cases outside the coverage list and those of make
# regress for every case. The d4l2 top-level model keeps it too, and its
# coverage cases passed with it at seed 1.
CODE_COVERAGE         ?=
COVERAGE_FLAGS        := --coverage-line --coverage-user
COVERAGE_CASE         := --no-assert-case
COVERAGE_CASE_CHECKED := dv/top/sim_d4l2.f
COVERAGE_TOP_CONFIG   := $(CURDIR)/dv/coverage/top.vlt

# coverage options of a cocotb model   $(1) toplevel   $(2) file list
coverage_flags = $(COVERAGE_FLAGS) $(if $(filter $(COVERAGE_CASE_CHECKED),$(2)),,$(COVERAGE_CASE)) \
  $(if $(filter utm_top,$(1)),$(COVERAGE_TOP_CONFIG))

verilator_key = $(subst /,_,$(subst =,-,$(strip $(2) $(basename $(5)) $(6) $(7))))
verilator_obj = $(if $(CODE_COVERAGE),$(BUILD)/model/$(subst $() ,_,$(call verilator_key,$(1),$(2),$(3),$(4),$(5),$(6),$(7))),$(BUILD)/test/$(1)/obj)

# Outside coverage mode a model is verilated again on every run, so that a
# change of the RTL is never missed.
.PHONY: verilator-always
verilator-always:

# In coverage mode Verilator's run-time library is compiled once, in an empty
# model with the same options, and copied into each cocotb model before its
# C++ is compiled. It costs about 40 seconds of compile time per model.
VERILATOR_RUNTIME = $(BUILD)/model/runtime

$(VERILATOR_RUNTIME)/Vtop:
	@mkdir -p $(@D)
	@printf 'module utm_runtime_stub (input logic clk);\nendmodule\n' > $(@D)/stub.sv
	@(cd $(@D) && $(VERILATOR) --cc --exe --vpi $(VERILATOR_FLAGS) $(COVERAGE_FLAGS) $(COVERAGE_CASE) \
	    --prefix Vtop -o Vtop -Mdir . --top-module utm_runtime_stub stub.sv \
	    -LDFLAGS "-Wl,-rpath,$(COCOTB_LIBS) -L$(COCOTB_LIBS) -lcocotbvpi_verilator" \
	    $(COCOTB_SHARE)/lib/verilator/verilator.cpp && \
	  $(MAKE) --no-print-directory -f Vtop.mk $(VERILATOR_MAKE) Vtop) > $(@D)/build.log 2>&1 \
	  || { echo "FAIL $(@D): build, see $(@D)/build.log"; rm -f $@; exit 1; }

# ----------------------------------------------------------------------------
# cocotb model, one rule per model folder
#   $(1) model folder   $(2) toplevel   $(5) file list   $(6) defines
#   $(7) toplevel parameters
# ----------------------------------------------------------------------------

define verilator_cocotb_model
VERILATOR_MODELS += $(1)
$(1)/Vtop: $(if $(CODE_COVERAGE),| $(VERILATOR_RUNTIME)/Vtop,verilator-always)
	@mkdir -p $(1)
	@(cd $(1) && $(VERILATOR) --cc --exe --vpi --public-depth 1 \
	    $(VERILATOR_FLAGS) $(if $(CODE_COVERAGE),$(call coverage_flags,$(2),$(5))) \
	    --prefix Vtop -o Vtop -Mdir . --top-module $(2) \
	    -F $(call sim_list,$(5)) $(addprefix +define+,$(6)) $(addprefix -G,$(7)) \
	    -LDFLAGS "-Wl,-rpath,$$(COCOTB_LIBS) -L$$(COCOTB_LIBS) -lcocotbvpi_verilator" \
	    $$(COCOTB_SHARE)/lib/verilator/verilator.cpp && \
	  $(if $(CODE_COVERAGE),cp $(CURDIR)/$(VERILATOR_RUNTIME)/verilated*.o . && )\
	  $$(MAKE) --no-print-directory -f Vtop.mk $(VERILATOR_MAKE) Vtop) > $(1)/build.log 2>&1 \
	  || { echo "FAIL $(1): build, see $(1)/build.log"; \
	       grep -m 8 -E '%Error|error:' $(1)/build.log | sed 's/^/  /'; \
	       rm -f $(1)/Vtop; exit 1; }
endef

# ----------------------------------------------------------------------------
# cocotb testbench on Verilator, with compile-NAME to build it without running
#   $(1) name   $(2) toplevel   $(3) test folder   $(4) test module
#   $(5) file list   $(6) defines (NAME=VALUE ...)   $(7) toplevel parameters
# ----------------------------------------------------------------------------

define cocotb_test_verilator
$(if $(filter $(call verilator_obj,$(1),$(2),$(3),$(4),$(5),$(6),$(7)),$(VERILATOR_MODELS)),,$(eval $(call verilator_cocotb_model,$(call verilator_obj,$(1),$(2),$(3),$(4),$(5),$(6),$(7)),$(2),,,$(5),$(6),$(7))))
TESTS += test-$(1)
.PHONY: test-$(1) compile-$(1)
compile-$(1): $(call verilator_obj,$(1),$(2),$(3),$(4),$(5),$(6),$(7))/Vtop
	@mkdir -p $(BUILD)/test/$(1)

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
	@(cd $(BUILD)/test/$(1)/obj && $(VERILATOR) --main --exe $(VERILATOR_FLAGS) $(COVERAGE_FLAGS) $(COVERAGE_CASE) -Wno-fatal \
	    --prefix Vtop -o Vtop -Mdir . --top-module $(2) \
	    -F $(call sim_list,$(3)) $(addprefix +define+,$(4)) && \
	  $$(MAKE) --no-print-directory -f Vtop.mk $(VERILATOR_MAKE) Vtop) \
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
