# ============================================================================
# tests.mk
# Heap level random tests
# ============================================================================

LEVEL_RANDOM_LIST := rtl/utm_level_sim.f

# name, D, LEVELS, LEVEL
define level_random
$$(eval $$(call cocotb_test,level_random_$(1),utm_level,dv/level_random,test_level_random,$$(LEVEL_RANDOM_LIST),UTM_D=$(2) UTM_LEVELS=$(3),LEVEL=$(4)))
endef

$(eval $(call level_random,d4_l2_1,4,2,1))
$(eval $(call level_random,d4_l4_3,4,4,3))
$(eval $(call level_random,d8_l3_2,8,3,2))
$(eval $(call level_random,d8_l4_3,8,4,3))
$(eval $(call level_random,d32_l2_1,32,2,1))
$(eval $(call level_random,d32_l4_2,32,4,2))
$(eval $(call level_random,d32_l4_3,32,4,3))
$(eval $(call level_random,d64_l3_2,64,3,2))
