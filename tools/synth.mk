# ============================================================================
# synth.mk
# Synthesis, elaboration and layout rules
# ============================================================================

SYNTH        ?= gatesyn
LAYOUT_EXE   ?= $(shell command -v laypnr)
NPROC        ?= $(shell nproc)

PLATFORM_DIR  = $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS    = $(PLATFORM_DIR)/lib/NLDM
STD_LIBS_WC   = $(addprefix $(ASAP7_LIBS)/asap7sc7p5t_, \
                  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS    = $(sort $(wildcard $(ASAP7_LIBS)/fakeram7_*.lib $(ASAP7_LIBS)/fakeregfile_*.lib))
DONT_USE      = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ----------------------------------------------------------------------------
# Elaboration checks, as used by the Makefile's elab target
#   synth_lint         $(1) build list
#   synth_lint_macros  $(1) build list   $(2) list of the macro models
# ----------------------------------------------------------------------------

synth_lint = $(SYNTH) lint --top $(TOP) --rules chip --no-latches -F $(1)

synth_lint_macros = $(SYNTH) lint --top $(TOP) --rules chip --no-latches -D UTM_ASAP7_MACROS \
  $(addprefix --ours $(dir $(2)),$(filter %.sv,$(shell cat $(2)))) -F $(1)

# ----------------------------------------------------------------------------
# Synthesis of one build with macros
#   $(1) build list   $(2) output folder
# ----------------------------------------------------------------------------

define synth_build
	@test -n "$(FLOW_HOME)" || { echo "FAIL synthesis: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(2)
	SYNTH_LIBS="$(STD_LIBS_WC) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" SYNTH_THREADS=$(NPROC) \
	  $(SYNTH) tools/synth.tcl $(TOP) $(1) syn/utm.sdc $(2) UTM_ASAP7_MACROS \
	  > $(2)/synth.log 2>&1 || { tail -20 $(2)/synth.log; echo "FAIL synthesis: see $(2)/synth.log"; exit 1; }
	@grep -E '^Note: \[FLOW-04[02]\]' $(2)/synth.log
	@cat $(2)/results.rpt
endef

.PHONY: synth pnr

synth:
	$(call synth_build,rtl/build_default.f,$(BUILD)/synth)
	@cat $(BUILD)/synth/units.rpt

# ----------------------------------------------------------------------------
# Layout of the layout build under the stock flow
# ----------------------------------------------------------------------------

PNR_DIR   = $(CURDIR)/$(BUILD)/pnr
PNR_FLOW  = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              WORK_HOME=$(PNR_DIR) FLOW_VARIANT=base NUM_CORES=$(NPROC) \
              OPENROAD_EXE=$(LAYOUT_EXE) SYNTH_NETLIST_FILES=$(PNR_DIR)/synth/$(TOP).v

pnr:
	$(call synth_build,rtl/build_pnr.f,$(PNR_DIR)/synth)
	@test -x "$(LAYOUT_EXE)" || { echo "FAIL pnr: no router"; exit 1; }
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; echo "FAIL pnr: see $(PNR_DIR)/flow.log"; exit 1; }
	@$(PYTHON) syn/pnr_check.py $(PNR_DIR)/logs/asap7/utm/base $(PNR_DIR)/reports/asap7/utm/base WC BC

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist of the layout build to its RTL
# ----------------------------------------------------------------------------

# Two proofs make the chain: the RTL against the netlist that was laid out,
# guided by the inner stages of its synthesis, and that netlist against the
# routed one, register by register. The synthesis is run again with its
# stages and must give the laid-out netlist byte for byte. The checker
# refuses inputs in its working folder, so they lie one folder below it.
EQ_DIR        = $(CURDIR)/$(BUILD)/eqcheck
EQ_BUDGET    ?= 5400
PNR_RESULTS   = $(PNR_DIR)/results/asap7/utm/base
EQ_LIBS       = $(STD_LIBS_WC) $(MACRO_LIBS)

empty :=
space := $(empty) $(empty)
comma := ,

#   $(1) golden files   $(2) candidate files   $(3) further keys
define eqcheck_job
input_paths:
  - [$(1)]
  - [$(2)]
verilog_design1_top: 'utm_top'
verilog_design2_top: 'utm_top'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]
clock: ['clk']
budget_wall_s: $(EQ_BUDGET)
threads: $(NPROC)
$(3)
endef

define eqcheck_synth_keys
mode: replace
golden_x: dont_care
coarse_cells: true
hints: ['in/stages']
report_json: 'synth.json'
endef

export eqcheck_synth_job  = $(call eqcheck_job,'in/ref.v'$(comma) 'in/ref.v.boxes','in/synth.v',$(eqcheck_synth_keys))
export eqcheck_routed_job = $(call eqcheck_job,'in/synth.v','in/routed.v',report_json: 'routed.json')

# run one job in its working folder; only exit 0 passes
#   $(1) job name
define eqcheck_run
	@echo "$$eqcheck_$(1)_job" > $(EQ_DIR)/$(1)/job.yaml
	@cd $(EQ_DIR)/$(1) && eqcheck --config job.yaml > eqcheck.log 2>&1; rc=$$?; \
	  tail -4 eqcheck.log; \
	  if [ $$rc -eq 0 ]; then echo "PASS equiv-$(1)"; \
	  else echo "FAIL equiv-$(1): exit $$rc, see $(EQ_DIR)/$(1)/eqcheck.log"; exit 1; fi
endef

.PHONY: equiv equiv-synth equiv-routed

equiv: equiv-synth equiv-routed

equiv-synth: export SYNTH_STAGES = $(EQ_DIR)/synth/in/stages
equiv-synth:
	@test -f $(PNR_DIR)/synth/$(TOP).v || { echo "FAIL equiv-synth: no layout netlist, run make pnr first"; exit 1; }
	@rm -rf $(EQ_DIR)/synth && mkdir -p $(EQ_DIR)/synth/in
	$(call synth_build,rtl/build_pnr.f,$(EQ_DIR)/synth/netlist)
	@cmp -s $(EQ_DIR)/synth/netlist/$(TOP).v $(PNR_DIR)/synth/$(TOP).v || \
	  { echo "FAIL equiv-synth: synthesis with stages differs from the netlist that was laid out"; exit 1; }
	$(SYNTH) ref --top $(TOP) $(addprefix --lib ,$(EQ_LIBS)) -D UTM_ASAP7_MACROS -F rtl/build_pnr.f \
	  -o $(EQ_DIR)/synth/in/ref.v --findings $(EQ_DIR)/synth/in/findings.txt > $(EQ_DIR)/synth/ref.log 2>&1 || \
	  { tail -20 $(EQ_DIR)/synth/ref.log; echo "FAIL equiv-synth: reference not written"; exit 1; }
	cp $(PNR_DIR)/synth/$(TOP).v $(EQ_DIR)/synth/in/synth.v
	$(call eqcheck_run,synth)

equiv-routed:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "FAIL equiv-routed: no routed netlist, run make pnr first"; exit 1; }
	@rm -rf $(EQ_DIR)/routed && mkdir -p $(EQ_DIR)/routed/in
	cp $(PNR_DIR)/synth/$(TOP).v $(EQ_DIR)/routed/in/synth.v
	cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/routed/in/routed.v
	$(call eqcheck_run,routed)

# Unit by unit: the same script keeps the units' ports, each unit is proved
# against its RTL, and the top, with the units as black boxes, against the
# top of the netlist. The levels stay in the top. The top's reset
# synchronizer feeds the units' reset pins, which the pulse rule cannot pair
# across the boxes, so the top job drops that rule.
EQ_UNITS      = utm_ingress utm_order utm_alloc utm_lcache utm_root utm_evq utm_axim utm_sweep utm_csr
EQ_UNIT_DIR   = $(EQ_DIR)/units
EQ_UNIT_LIST ?= $(TOP) $(EQ_UNITS)

export eqcheck_unit_job = $(call eqcheck_job,'in/ref.v'$(comma) 'in/ref.v.boxes','in/netlist.v'$(comma) 'in/ref.v.boxes',$(eqcheck_synth_keys))

.PHONY: equiv-units

$(EQ_UNIT_DIR)/netlist/utm_top.v: export SYNTH_STAGES = $(EQ_UNIT_DIR)/stages
$(EQ_UNIT_DIR)/netlist/utm_top.v: export SYNTH_KEEP = $(EQ_UNITS)
$(EQ_UNIT_DIR)/netlist/utm_top.v: $(wildcard rtl/*.sv rtl/*.f) syn/utm.sdc tools/synth.tcl
	@rm -rf $(EQ_UNIT_DIR) && mkdir -p $(EQ_UNIT_DIR)
	$(call synth_build,rtl/build_pnr.f,$(EQ_UNIT_DIR)/netlist)

equiv-units: $(EQ_UNIT_DIR)/netlist/utm_top.v
	@status=0; for unit in $(EQ_UNIT_LIST); do \
	  job=$(EQ_UNIT_DIR)/$$unit; rm -rf $$job; mkdir -p $$job/in; cp -r $(EQ_UNIT_DIR)/stages $$job/in/stages; \
	  if [ $$unit = $(TOP) ]; then boxes="$(addprefix --blackbox ,$(EQ_UNITS))"; rule="control_rule: off"; \
	  else boxes=; rule=; fi; \
	  $(SYNTH) ref --top $$unit $(addprefix --lib ,$(EQ_LIBS)) $$boxes -D UTM_ASAP7_MACROS -F rtl/build_pnr.f \
	    -o $$job/in/ref.v --findings $$job/in/findings.txt > $$job/ref.log 2>&1 || \
	    { echo "FAIL equiv-units $$unit: reference not written"; status=1; continue; }; \
	  if [ $$unit = $(TOP) ]; then \
	    awk -v units=" $(EQ_UNITS) " '/^module /{name=$$2; sub(/\(.*/, "", name); skip=index(units, " " name " ")} \
	      !skip {print} /^endmodule/{skip=0}' $(EQ_UNIT_DIR)/netlist/$(TOP).v > $$job/in/netlist.v; \
	  else cp $(EQ_UNIT_DIR)/netlist/$(TOP).v $$job/in/netlist.v; fi; \
	  { echo "$$eqcheck_unit_job" | sed "s/'$(TOP)'/'$$unit'/"; echo "$$rule"; } > $$job/job.yaml; \
	  (cd $$job && eqcheck --config job.yaml > eqcheck.log 2>&1); rc=$$?; \
	  if [ $$rc -eq 0 ]; then echo "PASS equiv-units $$unit"; \
	  else echo "FAIL equiv-units $$unit: exit $$rc, see $$job/eqcheck.log"; status=1; fi; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation of a synthesized build
# ----------------------------------------------------------------------------

# Every register and memory starts unknown: the simulator runs in four states
# with no random start, and the cells run without their timing.
GATES_DIR     = $(BUILD)/gates
GATES_NETLIST = $(CURDIR)/$(GATES_DIR)/synth/utm_top.v

$(GATES_NETLIST): $(wildcard rtl/*.sv rtl/*.f) syn/utm.sdc tools/synth.tcl
	$(call synth_build,$(GATES_BUILD),$(GATES_DIR)/synth)

# cocotb test on the netlist, outside the test list of the CI
#   $(1) name   $(2) test folder   $(3) test module   $(4) file list
define gates_cocotb_test
.PHONY: test-$(1)
test-$(1): $(GATES_NETLIST)
	@mkdir -p $(BUILD)/test/$(1)
	@rm -f $(BUILD)/test/$(1)/results.xml
	cd $(BUILD)/test/$(1) && \
	  COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=utm_top COCOTB_RANDOM_SEED=$(SEED) \
	  COCOTB_RESULTS_FILE=results.xml UTM_NETLIST=$(GATES_NETLIST) \
	  PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) LIBPYTHON_LOC=$$(LIBPYTHON) \
	  GPI_USERS="$$(LIBPYTHON);$$(PYGPI_ENTRY)" \
	  PYTHONPATH=$(CURDIR)/$(2):$(CURDIR)/dv/top:$(CURDIR)/dv/common:$(CURDIR)/dv/model \
	  $(SIM) sim -F $(CURDIR)/$(4) $(GATES_NETLIST) --top utm_top -nospecify \
	    --timescale 1ns/1ps -vpi $$(COCOTB_VPI) --seed $(SEED) \
	    > sim.log 2>&1; echo $$$$? > sim.rc
	@$(PYTHON) $(CURDIR)/tools/check_results.py $(BUILD)/test/$(1)
endef

# SystemVerilog bench around the netlist that ends in $$finish
#   $(1) name   $(2) bench top   $(3) file list
define gates_sv_test
.PHONY: test-$(1)
test-$(1): $(GATES_NETLIST)
	@mkdir -p $(BUILD)/test/$(1)
	cd $(BUILD)/test/$(1) && \
	  $(SIM) sim -F $(CURDIR)/$(3) $(GATES_NETLIST) --top $(2) -nospecify \
	    --timescale 1ns/1ps --seed $(SEED) > sim.log 2>&1; echo $$$$? > sim.rc
	@$(PYTHON) $(CURDIR)/tools/check_results.py $(BUILD)/test/$(1)
endef
