# ============================================================================
# verilator.mk
# Verilator rules for cocotb testbenches
# ============================================================================

# Verilator runs the same cocotb testbenches as the simulator rules of
# tools/sim.mk and shares their result check.

VERILATOR      ?= verilator
VERILATOR_JOBS ?= $(shell nproc)
VERILATOR_OPT  ?= -O1
VERILATOR_SEED ?= $(SEED)

COCOTB_SHARE    = $(eval COCOTB_SHARE := $$(shell $(PYTHON) -m cocotb_tools.config --share))$(COCOTB_SHARE)
COCOTB_LIBS     = $(eval COCOTB_LIBS := $$(shell $(PYTHON) -m cocotb_tools.config --lib-dir))$(COCOTB_LIBS)

# ----------------------------------------------------------------------------
# cocotb testbench on Verilator, with compile-NAME to build it without running
#   $(1) name   $(2) toplevel   $(3) test folder   $(4) test module
#   $(5) file list   $(6) defines (NAME=VALUE ...)   $(7) toplevel parameters
# ----------------------------------------------------------------------------

# Initial values are drawn at run time (--x-initial unique with
# +verilator+rand+reset+2) from VERILATOR_SEED, in place of the simulator's
# random two-state start. Only the top level is made public, because the
# benches drive and read its ports alone and a fully public model has 70%
# more C++ to compile. UNOPTFLAT is waived because the comparator trees keep
# their nodes in one array, which Verilator takes for a loop. The
# elaboration check still refuses real combinational loops.

define cocotb_test_verilator
TESTS += test-$(1)
.PHONY: test-$(1) compile-$(1)
compile-$(1):
	@mkdir -p $(BUILD)/test/$(1)
	@if $(VERILATOR) --cc --exe --build -j $(VERILATOR_JOBS) --vpi --public-depth 1 \
	    --timing --assert --x-assign unique --x-initial unique -Wno-UNOPTFLAT \
	    --prefix Vtop -o Vtop -Mdir $(BUILD)/test/$(1)/obj \
	    --top-module $(2) --timescale 1ns/1ps $(CURDIR)/rtl/utm_waivers.vlt \
	    -F $(call sim_list,$(5)) $(addprefix +define+,$(6)) $(addprefix -G,$(7)) \
	    -MAKEFLAGS "OPT_FAST=$(VERILATOR_OPT) OPT_SLOW=$(VERILATOR_OPT) OPT_GLOBAL=$(VERILATOR_OPT)" \
	    -LDFLAGS "-Wl,-rpath,$$(COCOTB_LIBS) -L$$(COCOTB_LIBS) -lcocotbvpi_verilator" \
	    $$(COCOTB_SHARE)/lib/verilator/verilator.cpp \
	    > $(BUILD)/test/$(1)/build.log 2>&1; then :; else \
	  echo "FAIL $(1): build, see $(BUILD)/test/$(1)/build.log"; \
	  grep -m 8 -E '%Error|error:' $(BUILD)/test/$(1)/build.log | sed 's/^/  /'; \
	  exit 1; \
	fi

test-$(1): compile-$(1)
	@rm -f $(BUILD)/test/$(1)/results.xml $(BUILD)/test/$(1)/sim.rc
	cd $(BUILD)/test/$(1) && \
	  COCOTB_TEST_MODULES=$(4) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(SEED) \
	  COCOTB_RESULTS_FILE=results.xml COCOTB_TRUST_INERTIAL_WRITES=1 \
	  PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) LIBPYTHON_LOC=$$(LIBPYTHON) \
	  GPI_USERS="$$(LIBPYTHON);$$(PYGPI_ENTRY)" \
	  PYTHONPATH=$(CURDIR)/$(3):$(CURDIR)/dv/common:$(CURDIR)/dv/model \
	  obj/Vtop +verilator+rand+reset+2 +verilator+seed+$$(VERILATOR_SEED) \
	    > sim.log 2>&1; echo $$$$? > sim.rc
	@$(PYTHON) $(CURDIR)/tools/check_results.py $(BUILD)/test/$(1)
endef
