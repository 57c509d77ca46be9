# ============================================================================
# tests.mk
# Command ingress tests
# ============================================================================

INGRESS_LIST := rtl/utm_ingress_sim.f

define ingress_test
$$(eval $$(call cocotb_test,$(1),utm_ingress,dv/ingress,test_ingress,$(INGRESS_LIST),$(2)))
test-$(1): export UTM_DEFINES := $(2)
endef

$(eval $(call ingress_test,ingress_p8_o64,UTM_PORTS=8 UTM_OWNERS=64))
$(eval $(call ingress_test,ingress_p1_o1,UTM_PORTS=1 UTM_OWNERS=1 UTM_D=4 UTM_LEVELS=2))
$(eval $(call ingress_test,ingress_p3_o64,UTM_PORTS=3 UTM_OWNERS=64 UTM_D=8 UTM_LEVELS=3))
$(eval $(call ingress_test,ingress_p8_o1,UTM_PORTS=8 UTM_OWNERS=1 UTM_D=16 UTM_LEVELS=2))
