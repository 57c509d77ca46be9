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
	@rm -rf $(2) && mkdir -p $(2)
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

# The layout takes the synthesis that keeps the units' ports, with its inner
# stages, so that the unit proofs of equiv-units hold for the very netlist
# that is laid out.
EQ_UNITS      = utm_ingress utm_order utm_alloc utm_lcache utm_root utm_evq utm_axim utm_sweep utm_csr

# The window gave no answer as one proof, so its parts keep their ports too
EQ_PARTS      = utm_order_merge utm_order_deps utm_order_issue utm_order_entries utm_order_cpl

PNR_DIR       = $(CURDIR)/$(BUILD)/pnr
PNR_CORES    ?= 6
PNR_NETLIST   = $(PNR_DIR)/synth/utm_top.v
PNR_FLOW      = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                  WORK_HOME=$(PNR_DIR) FLOW_VARIANT=base NUM_CORES=$(PNR_CORES) \
                  OPENROAD_EXE=$(LAYOUT_EXE) SYNTH_NETLIST_FILES=$(PNR_NETLIST)

$(PNR_NETLIST): export SYNTH_STAGES = $(PNR_DIR)/synth/stages
$(PNR_NETLIST): export SYNTH_KEEP = $(EQ_UNITS) $(EQ_PARTS)
$(PNR_NETLIST): $(wildcard rtl/*.sv rtl/*.f) syn/utm.sdc tools/synth.tcl
	@rm -rf $(PNR_DIR)/synth
	$(call synth_build,rtl/build_pnr.f,$(PNR_DIR)/synth)

pnr: $(PNR_NETLIST)
	@test -x "$(LAYOUT_EXE)" || { echo "FAIL pnr: no router"; exit 1; }
	/usr/bin/time -v -o $(PNR_DIR)/flow.time $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || \
	  { tail -30 $(PNR_DIR)/flow.log; echo "FAIL pnr: see $(PNR_DIR)/flow.log"; exit 1; }
	@grep -E 'Elapsed|Maximum resident' $(PNR_DIR)/flow.time
	@$(PYTHON) syn/pnr_check.py $(PNR_DIR)/logs/asap7/utm/base $(PNR_DIR)/reports/asap7/utm/base WC BC

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist of the layout build to its RTL
# ----------------------------------------------------------------------------

# The chain has two links, both on the netlist that was laid out: each unit
# and the top against their RTL (equiv-units), and the netlist against the
# routed one, register by register (equiv-routed). One job of the whole
# design against its RTL ran out of memory with the checker at 10 GB. The
# checker refuses inputs in its working folder, so they lie one folder below.
EQ_DIR        = $(CURDIR)/$(BUILD)/eqcheck
EQ_BUDGET    ?= 5400
EQ_THREADS   ?= 6
EQ_RSS_GB    ?= 8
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
budget_rss_gb: $(EQ_RSS_GB)
threads: $(EQ_THREADS)
$(3)
endef

define eqcheck_synth_keys
mode: replace
golden_x: dont_care
coarse_cells: true
hints: ['in/stages']
report_json: 'synth.json'
endef

export eqcheck_routed_job = $(call eqcheck_job,'in/synth.v','in/routed.v',report_json: 'routed.json')

.PHONY: equiv equiv-routed equiv-units

equiv: equiv-units equiv-routed

equiv-routed:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "FAIL equiv-routed: no routed netlist, run make pnr first"; exit 1; }
	@rm -rf $(EQ_DIR)/routed && mkdir -p $(EQ_DIR)/routed/in
	cp $(PNR_NETLIST) $(EQ_DIR)/routed/in/synth.v
	cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/routed/in/routed.v
	@echo "$$eqcheck_routed_job" > $(EQ_DIR)/routed/job.yaml
	@cd $(EQ_DIR)/routed && /usr/bin/time -v -o eqcheck.time eqcheck --config job.yaml > eqcheck.log 2>&1; rc=$$?; \
	  tail -4 eqcheck.log; grep -E 'Elapsed|Maximum resident' eqcheck.time; \
	  if [ $$rc -eq 0 ]; then echo "PASS equiv-routed"; \
	  else echo "FAIL equiv-routed: exit $$rc, see $(EQ_DIR)/routed/eqcheck.log"; exit 1; fi

# Unit by unit on the netlist of make pnr: each unit is proved against its
# RTL, and the top, with the units as black boxes, against the top of the
# netlist. The window is proved the same way with its parts as black boxes,
# and each part alone. The levels stay in the top. The top's reset
# synchronizer feeds the units' reset pins, which the pulse rule cannot pair
# across the boxes, so the top job drops that rule.
EQ_UNIT_DIR   = $(EQ_DIR)/units
EQ_UNIT_LIST ?= $(TOP) $(EQ_UNITS) $(EQ_PARTS)

# boxes of each job that has any, taken out of its copy of the netlist
EQ_BOXES_$(TOP)   = $(EQ_UNITS)
EQ_BOXES_utm_order = $(EQ_PARTS)

# A part's reference takes the parameters of its one instance in utm_order,
# whose window holds 64 + 16 + 1 + 1 entries. Other values change the port
# widths or the logic, so the job then fails.
EQ_PARAMS_utm_order_merge   = ENTRIES=82 SOURCES=6 SRC_EXPIRE=0 SRC_CMD=1
EQ_PARAMS_utm_order_deps    = ENTRIES=82 SOURCES=6 EXPIRE_FIRST=64 EXPIRE_ENTRIES=16
EQ_PARAMS_utm_order_issue   = ENTRIES=82
EQ_PARAMS_utm_order_entries = ENTRIES=82 SOURCES=6 SRC_EXPIRE=0 SRC_CMD=1 SRC_TAKE=2 SRC_HARVEST=3 \
                              SRC_FENCE=4 SRC_SWEEP=5
EQ_PARAMS_utm_order_cpl     = ENTRIES=82

export eqcheck_unit_job = $(call eqcheck_job,'in/ref.v'$(comma) 'in/ref.v.boxes','in/netlist.v'$(comma) 'in/ref.v.boxes',$(eqcheck_synth_keys))

equiv-units: $(addprefix equiv-unit-,$(EQ_UNIT_LIST))

equiv-unit-%:
	@test -f $(PNR_NETLIST) || { echo "FAIL equiv-units $*: no layout netlist, run make pnr first"; exit 1; }
	@for part in $(EQ_BOXES_$*); do grep -q "^module $$part(" $(PNR_NETLIST) || \
	  { echo "FAIL equiv-units $*: $$part has no module of its own in the layout netlist"; exit 1; }; done
	@job=$(EQ_UNIT_DIR)/$*; rm -rf $$job; mkdir -p $$job/in; cp -r $(PNR_DIR)/synth/stages $$job/in/stages; \
	  if [ $* = $(TOP) ]; then rule="control_rule: off"; else rule=; fi; \
	  $(SYNTH) ref --top $* $(addprefix --lib ,$(EQ_LIBS)) $(addprefix --blackbox ,$(EQ_BOXES_$*)) \
	    $(addprefix -G ,$(EQ_PARAMS_$*)) -D UTM_ASAP7_MACROS -F rtl/build_pnr.f \
	    -o $$job/in/ref.v --findings $$job/in/findings.txt > $$job/ref.log 2>&1 || \
	    { echo "FAIL equiv-units $*: reference not written"; exit 1; }; \
	  awk -v boxes=" $(EQ_BOXES_$*) " '/^module /{name=$$2; sub(/\(.*/, "", name); skip=index(boxes, " " name " ")} \
	    !skip {print} /^endmodule/{skip=0}' $(PNR_NETLIST) > $$job/in/netlist.v; \
	  { echo "$$eqcheck_unit_job" | sed "s/'$(TOP)'/'$*'/"; echo "$$rule"; } > $$job/job.yaml; \
	  (cd $$job && /usr/bin/time -v -o eqcheck.time eqcheck --config job.yaml > eqcheck.log 2>&1); rc=$$?; \
	  seconds=$$(awk -F': ' '/Elapsed/ {print $$2}' $$job/eqcheck.time); \
	  memory=$$(awk -F': ' '/Maximum resident/ {printf "%.1f GB", $$2 / 1048576}' $$job/eqcheck.time); \
	  if [ $$rc -eq 0 ]; then echo "PASS equiv-units $* ($$seconds, $$memory)"; \
	  else echo "FAIL equiv-units $*: exit $$rc, see $$job/eqcheck.log"; exit 1; fi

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
