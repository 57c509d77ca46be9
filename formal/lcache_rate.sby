[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --unroll-limit=100000 -DUTM_D=4 -DUTM_LEVELS=2 -DUTM_PORTS=2 -DUTM_OWNERS=4 -DUTM_CACHE_BLOCKS=4 utm_pkg.sv utm_ram_pkg.sv utm_ram_1rw_macro.sv utm_ram_1r1w_macro.sv utm_ram_1rw_tiles.sv utm_ram_1r1w_tiles.sv utm_ram_1rw.sv utm_ram_1r1w.sv utm_first_set.sv utm_lcache_pkg.sv utm_lcache_tags.sv utm_lcache_mshr.sv utm_lcache_wb.sv utm_lcache_exec.sv utm_lcache_reduce.sv utm_lcache_update.sv utm_lcache_events.sv utm_lcache_fence.sv utm_lcache_retry.sv utm_lcache.sv utm_lcache_props.sv --top utm_lcache
prep -top utm_lcache

[files]
../rtl/utm_pkg.sv
../rtl/utm_ram_pkg.sv
../rtl/utm_ram_1rw_macro.sv
../rtl/utm_ram_1r1w_macro.sv
../rtl/utm_ram_1rw_tiles.sv
../rtl/utm_ram_1r1w_tiles.sv
../rtl/utm_ram_1rw.sv
../rtl/utm_ram_1r1w.sv
../rtl/utm_first_set.sv
../rtl/utm_lcache_pkg.sv
../rtl/utm_lcache_tags.sv
../rtl/utm_lcache_mshr.sv
../rtl/utm_lcache_wb.sv
../rtl/utm_lcache_exec.sv
../rtl/utm_lcache_reduce.sv
../rtl/utm_lcache_update.sv
../rtl/utm_lcache_events.sv
../rtl/utm_lcache_fence.sv
../rtl/utm_lcache_retry.sv
../rtl/utm_lcache.sv
utm_lcache_props.sv
