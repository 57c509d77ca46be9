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
	@$(PYTHON) syn/pnr_check.py $(PNR_DIR)/logs/asap7/utm/base
