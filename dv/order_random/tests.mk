# ============================================================================
# tests.mk
# Operation window random tests
# ============================================================================

ORDER_RANDOM_LIST := rtl/utm_order_sim.f

# name, defines
define order_random
$$(eval $$(call cocotb_test,order_random_$(1),utm_order,dv/order_random,test_order_random,$$(ORDER_RANDOM_LIST),$(2)))
endef

$(eval $(call order_random,d4_l2,UTM_D=4 UTM_LEVELS=2 UTM_PORTS=4))
$(eval $(call order_random,d8_l4,UTM_D=8 UTM_LEVELS=4 UTM_PORTS=8))
$(eval $(call order_random,d64_l3,UTM_D=64 UTM_LEVELS=3 UTM_PORTS=8))
