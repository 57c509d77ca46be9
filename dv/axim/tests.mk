# ============================================================================
# tests.mk
# Memory master tests
# ============================================================================

AXIM_LIST := rtl/utm_axim_sim.f

define axim_test
$$(eval $$(call cocotb_test,$(1),utm_axim,dv/axim,test_axim,$(AXIM_LIST),$(2)))
test-$(1): export UTM_D := $(3)
endef

$(eval $(call axim_test,axim_d32,UTM_D=32,32))
$(eval $(call axim_test,axim_d4,UTM_D=4,4))
