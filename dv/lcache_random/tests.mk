# ============================================================================
# tests.mk
# Leaf cache random tests
# ============================================================================

LCACHE_RANDOM_LIST := rtl/utm_lcache_sim.f

# name, defines
define lcache_random
$$(eval $$(call cocotb_test,lcache_random_$(1),utm_lcache,dv/lcache_random,test_lcache_random,$$(LCACHE_RANDOM_LIST),$(2)))
endef

$(eval $(call lcache_random,d4_c4,UTM_D=4 UTM_LEVELS=4 UTM_CACHE_BLOCKS=4))
$(eval $(call lcache_random,d8_c4,UTM_D=8 UTM_LEVELS=4 UTM_CACHE_BLOCKS=4))
$(eval $(call lcache_random,d32_c64,UTM_D=32 UTM_LEVELS=3 UTM_CACHE_BLOCKS=64))
$(eval $(call lcache_random,d64_c64,UTM_D=64 UTM_LEVELS=3 UTM_CACHE_BLOCKS=64))
