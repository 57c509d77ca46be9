# ============================================================================
# tests.mk
# Event ring tests
# ============================================================================

EVQ_LIST := rtl/utm_evq_sim.f

define evq_test
$$(eval $$(call cocotb_test,$(1),utm_evq,dv/evq,test_evq,$(EVQ_LIST),UTM_D=$(2) UTM_OWNERS=$(3)))
test-$(1): export UTM_D := $(2)
test-$(1): export UTM_OWNERS := $(3)
endef

$(eval $(call evq_test,evq_d4_o1,4,1))
$(eval $(call evq_test,evq_d64_o64,64,64))
$(eval $(call evq_test,evq_d8_o5,8,5))
