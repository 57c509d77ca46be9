# ============================================================================
# tests.mk
# Allocator tests
# ============================================================================

ALLOC_LIST := rtl/utm_alloc_sim.f

define alloc_test
$$(eval $$(call cocotb_test,$(1),utm_alloc,dv/alloc,test_alloc,$(ALLOC_LIST),$(2)))
test-$(1): export UTM_DEFINES := $(2)
test-$(1): export COCOTB_TEST_FILTER := $(3)
endef

$(eval $(call alloc_test,alloc_d4_l2,UTM_D=4 UTM_LEVELS=2 UTM_CACHE_BLOCKS=4,))
$(eval $(call alloc_test,alloc_d4_l4,UTM_D=4 UTM_LEVELS=4 UTM_CACHE_BLOCKS=8,))
$(eval $(call alloc_test,alloc_d8_l3,UTM_D=8 UTM_LEVELS=3 UTM_CACHE_BLOCKS=12,))
$(eval $(call alloc_test,alloc_d32_l2,UTM_D=32 UTM_LEVELS=2 UTM_CACHE_BLOCKS=64,))
$(eval $(call alloc_test,alloc_d64_l2,UTM_D=64 UTM_LEVELS=2 UTM_CACHE_BLOCKS=16,))

# A million slots cannot be filled one by one, so the default geometry runs
# the tests that do not walk every slot.
$(eval $(call alloc_test,alloc_d32_l4,UTM_D=32 UTM_LEVELS=4 UTM_CACHE_BLOCKS=64,generation|resident|quiet|reset))
