# ============================================================================
# tests.mk
# Heap level directed tests
# ============================================================================

LEVEL_SIM := rtl/utm_level_sim.f


$(eval $(call cocotb_test,level_d4_l2_1,utm_level,dv/level,test_level,$(LEVEL_SIM),UTM_D=4 UTM_LEVELS=2,LEVEL=1))
$(eval $(call cocotb_test,level_d4_l4_3,utm_level,dv/level,test_level,$(LEVEL_SIM),UTM_D=4 UTM_LEVELS=4,LEVEL=3))
$(eval $(call cocotb_test,level_d8_l3_2,utm_level,dv/level,test_level,$(LEVEL_SIM),UTM_D=8 UTM_LEVELS=3,LEVEL=2))
$(eval $(call cocotb_test,level_d8_l4_3,utm_level,dv/level,test_level,$(LEVEL_SIM),UTM_D=8 UTM_LEVELS=4,LEVEL=3))
$(eval $(call cocotb_test,level_d16_l4_2,utm_level,dv/level,test_level,$(LEVEL_SIM),UTM_D=16 UTM_LEVELS=4,LEVEL=2))
$(eval $(call cocotb_test,level_d32_l4_1,utm_level,dv/level,test_level,$(LEVEL_SIM),UTM_D=32 UTM_LEVELS=4,LEVEL=1))
$(eval $(call cocotb_test,level_d32_l4_3,utm_level,dv/level,test_level,$(LEVEL_SIM),UTM_D=32 UTM_LEVELS=4,LEVEL=3))
$(eval $(call cocotb_test,level_d64_l3_2,utm_level,dv/level,test_level,$(LEVEL_SIM),UTM_D=64 UTM_LEVELS=3,LEVEL=2))
