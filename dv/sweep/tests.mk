# ============================================================================
# tests.mk
# Sweep unit tests
# ============================================================================

SWEEP_LIST := rtl/utm_sweep_sim.f

define sweep_test
$$(eval $$(call cocotb_test,$(1),utm_sweep,dv/sweep,test_sweep,$(SWEEP_LIST),$(2)))
test-$(1): export COCOTB_TEST_FILTER := $(3)
endef

$(eval $(call sweep_test,sweep_d4_l2,UTM_D=4 UTM_LEVELS=2 UTM_OWNERS=4,walk|reset))
$(eval $(call sweep_test,sweep_d4_l3,UTM_D=4 UTM_LEVELS=3,walk|reset))
$(eval $(call sweep_test,sweep_d4_l4,UTM_D=4 UTM_LEVELS=4,walk|reset))
$(eval $(call sweep_test,sweep_d8_l2,UTM_D=8 UTM_LEVELS=2 UTM_OWNERS=1,walk|reset))
$(eval $(call sweep_test,sweep_d8_l3,UTM_D=8 UTM_LEVELS=3,walk|reset))
$(eval $(call sweep_test,sweep_d8_l4,UTM_D=8 UTM_LEVELS=4,walk|reset))
$(eval $(call sweep_test,sweep_d32_l2,UTM_D=32 UTM_LEVELS=2,walk|reset))
$(eval $(call sweep_test,sweep_d32_l3,UTM_D=32 UTM_LEVELS=3,walk|reset))
$(eval $(call sweep_test,sweep_d32_l4,UTM_D=32 UTM_LEVELS=4,walk|reset))

# walk time of a full heap at the measurement geometry
$(eval $(call sweep_test,sweep_measure_d8_l4,UTM_D=8 UTM_LEVELS=4,measure))
