# ============================================================================
# tests.mk
# RAM and reset wrapper tests
# ============================================================================

RAM_LIST        := dv/ram/ram.f
RAM_MACROS_LIST := dv/ram/ram_macros.f

# flops
$(eval $(call sv_test,ram_1rw_w8_d16,tb_utm_ram_1rw,$(RAM_LIST),RAM_WIDTH=8 RAM_DEPTH=16))
$(eval $(call sv_test,ram_1rw_w37_d100,tb_utm_ram_1rw,$(RAM_LIST),RAM_WIDTH=37 RAM_DEPTH=100))
$(eval $(call sv_test,ram_1r1w_w8_d4,tb_utm_ram_1r1w,$(RAM_LIST),RAM_WIDTH=8 RAM_DEPTH=4))
$(eval $(call sv_test,ram_1r1w_w43_d32,tb_utm_ram_1r1w,$(RAM_LIST),RAM_WIDTH=43 RAM_DEPTH=32))

# largest array that stays in flops with macros enabled
$(eval $(call sv_test,ram_1rw_w64_d64_flops,tb_utm_ram_1rw,$(RAM_MACROS_LIST),RAM_WIDTH=64 RAM_DEPTH=64))
$(eval $(call sv_test,ram_1r1w_w128_d32_flops,tb_utm_ram_1r1w,$(RAM_MACROS_LIST),RAM_WIDTH=128 RAM_DEPTH=32))

# tiled on macros: padded columns, partial and non-power-of-two bank counts
$(eval $(call sv_test,ram_1rw_w300_d100_tiled,tb_utm_ram_1rw,$(RAM_MACROS_LIST),RAM_WIDTH=300 RAM_DEPTH=100))
$(eval $(call sv_test,ram_1rw_w40_d300_tiled,tb_utm_ram_1rw,$(RAM_MACROS_LIST),RAM_WIDTH=40 RAM_DEPTH=300))
$(eval $(call sv_test,ram_1rw_w2048_d64_tiled,tb_utm_ram_1rw,$(RAM_MACROS_LIST),RAM_WIDTH=2048 RAM_DEPTH=64 RAM_CYCLES=4000))
$(eval $(call sv_test,ram_1r1w_w100_d200_tiled,tb_utm_ram_1r1w,$(RAM_MACROS_LIST),RAM_WIDTH=100 RAM_DEPTH=200))
$(eval $(call sv_test,ram_1r1w_w64_d300_tiled,tb_utm_ram_1r1w,$(RAM_MACROS_LIST),RAM_WIDTH=64 RAM_DEPTH=300))
$(eval $(call sv_test,ram_1r1w_w1216_d1024_tiled,tb_utm_ram_1r1w,$(RAM_MACROS_LIST),RAM_WIDTH=1216 RAM_DEPTH=1024 RAM_CYCLES=8000))

# reset synchronizer
$(eval $(call sv_test,reset_sync_2,tb_utm_reset_sync,$(RAM_LIST),RESET_STAGES=2))
$(eval $(call sv_test,reset_sync_3,tb_utm_reset_sync,$(RAM_LIST),RESET_STAGES=3))
