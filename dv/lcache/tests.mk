# ============================================================================
# tests.mk
# Leaf cache directed tests
# ============================================================================

LCACHE_LIST := dv/lcache/lcache_tb.f

# D, levels and cache size of each build
$(eval $(call cocotb_test,lcache_d8_c4,tb_utm_lcache,dv/lcache,test_lcache,$(LCACHE_LIST),UTM_D=8 UTM_LEVELS=4 UTM_CACHE_BLOCKS=4))
$(eval $(call cocotb_test,lcache_d4_c4,tb_utm_lcache,dv/lcache,test_lcache,$(LCACHE_LIST),UTM_D=4 UTM_LEVELS=4 UTM_CACHE_BLOCKS=4))
$(eval $(call cocotb_test,lcache_d32_c64,tb_utm_lcache,dv/lcache,test_lcache,$(LCACHE_LIST),UTM_D=32 UTM_LEVELS=3 UTM_CACHE_BLOCKS=64))
$(eval $(call cocotb_test,lcache_d64_c64,tb_utm_lcache,dv/lcache,test_lcache,$(LCACHE_LIST),UTM_D=64 UTM_LEVELS=3 UTM_CACHE_BLOCKS=64))
