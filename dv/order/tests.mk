# ============================================================================
# tests.mk
# Operation window tests
# ============================================================================

ORDER_LIST := rtl/utm_order_sim.f

define order_test
$$(eval $$(call cocotb_test,$(1),utm_order,dv/order,test_order,$(ORDER_LIST),$(2)))
test-$(1): export UTM_DEFINES := $(2)
endef

# A full window takes four ports or more, because each port has at most 16
# commands open.
$(eval $(call order_test,order_d4_l2,UTM_D=4 UTM_LEVELS=2 UTM_PORTS=4))
$(eval $(call order_test,order_d8_l3,UTM_D=8 UTM_LEVELS=3 UTM_PORTS=8))
$(eval $(call order_test,order_d32_l4,UTM_D=32 UTM_LEVELS=4 UTM_PORTS=8))
$(eval $(call order_test,order_d64_l2,UTM_D=64 UTM_LEVELS=2 UTM_PORTS=5))
