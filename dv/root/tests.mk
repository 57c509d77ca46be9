# ============================================================================
# tests.mk
# Root and time base directed tests
# ============================================================================

ROOT_SIM := rtl/utm_root_sim.f

$(eval $(call cocotb_test,root_d32_l4,utm_root,dv/root,test_root,$(ROOT_SIM),UTM_D=32 UTM_LEVELS=4,))
$(eval $(call cocotb_test,root_d4_l2,utm_root,dv/root,test_root,$(ROOT_SIM),UTM_D=4 UTM_LEVELS=2,))
$(eval $(call cocotb_test,root_d8_l4,utm_root,dv/root,test_root,$(ROOT_SIM),UTM_D=8 UTM_LEVELS=4,))
$(eval $(call cocotb_test,root_d64_l3,utm_root,dv/root,test_root,$(ROOT_SIM),UTM_D=64 UTM_LEVELS=3,))
