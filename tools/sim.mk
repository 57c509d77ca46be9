# ============================================================================
# sim.mk
# Simulator rules for cocotb and SystemVerilog testbenches
# ============================================================================

SIM          ?= poppy
PYTHON       ?= python3
SEED         ?= 1
BUILD        ?= build

# Asked of cocotb once, and only by a run that starts a cocotb test
COCOTB_VPI    = $(eval COCOTB_VPI := $$(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus))$(COCOTB_VPI)
LIBPYTHON     = $(eval LIBPYTHON := $$(shell $(PYTHON) -m cocotb_tools.config --libpython))$(LIBPYTHON)
PYGPI_ENTRY   = $(eval PYGPI_ENTRY := $$(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point))$(PYGPI_ENTRY)

TESTS        :=

# RTL folder of the tests. A file list under rtl/ is read from here, so that
# a run against a copy of the RTL (make mutants) needs only RTL_DIR=COPY.
# Lists elsewhere can name RTL files as $RTL_DIR/FILE, which the simulator
# reads from the environment.
RTL_DIR      ?= $(CURDIR)/rtl
export RTL_DIR

sim_list = $(if $(filter rtl/%,$(1)),$(abspath $(RTL_DIR))/$(patsubst rtl/%,%,$(1)),$(CURDIR)/$(1))

# ----------------------------------------------------------------------------
# cocotb testbench, with compile-NAME to build it without running
#   $(1) name   $(2) toplevel   $(3) test folder   $(4) test module
#   $(5) file list   $(6) defines (NAME=VALUE ...)   $(7) toplevel parameters
# ----------------------------------------------------------------------------

define cocotb_test
TESTS += test-$(1)
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(BUILD)/test/$(1)
	@rm -f $(BUILD)/test/$(1)/results.xml
	cd $(BUILD)/test/$(1) && \
	  COCOTB_TEST_MODULES=$(4) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(SEED) \
	  COCOTB_RESULTS_FILE=results.xml \
	  PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) LIBPYTHON_LOC=$$(LIBPYTHON) \
	  GPI_USERS="$$(LIBPYTHON);$$(PYGPI_ENTRY)" \
	  PYTHONPATH=$(CURDIR)/$(3):$(CURDIR)/dv/common:$(CURDIR)/dv/model \
	  $(SIM) sim -F $(call sim_list,$(5)) $(addprefix +define+,$(6)) $(addprefix -G,$(7)) \
	    --top $(2) --timescale 1ns/1ps -vpi $$(COCOTB_VPI) \
	    --two-state=random:$(SEED) --two-state-module $(2) --seed $(SEED) \
	    > sim.log 2>&1; echo $$$$? > sim.rc
	@$(PYTHON) $(CURDIR)/tools/check_results.py $(BUILD)/test/$(1)

.PHONY: compile-$(1)
compile-$(1):
	@mkdir -p $(BUILD)/test/$(1)
	$(SIM) sim --lint-only -F $(call sim_list,$(5)) $(addprefix +define+,$(6)) $(addprefix -G,$(7)) \
	  --top $(2) > $(BUILD)/test/$(1)/compile.log 2>&1
endef

# ----------------------------------------------------------------------------
# SystemVerilog testbench that ends in $$finish and fails on $$error, with
# compile-NAME as above
#   $(1) name   $(2) top   $(3) file list   $(4) defines
# ----------------------------------------------------------------------------

define sv_test
TESTS += test-$(1)
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(BUILD)/test/$(1)
	cd $(BUILD)/test/$(1) && \
	  $(SIM) sim -F $(call sim_list,$(3)) $(addprefix +define+,$(4)) --top $(2) \
	    --two-state=random:$(SEED) --seed $(SEED) > sim.log 2>&1; echo $$$$? > sim.rc
	@$(PYTHON) $(CURDIR)/tools/check_results.py $(BUILD)/test/$(1)

.PHONY: compile-$(1)
compile-$(1):
	@mkdir -p $(BUILD)/test/$(1)
	$(SIM) sim --lint-only -F $(call sim_list,$(3)) $(addprefix +define+,$(4)) --top $(2) \
	  > $(BUILD)/test/$(1)/compile.log 2>&1
endef
