// Leaf cache
utm_pkg.sv
-F utm_ram.f
utm_first_set.sv
utm_lcache_pkg.sv
utm_lcache_tags.sv
utm_lcache_mshr.sv
utm_lcache_wb.sv
utm_lcache_exec.sv
utm_lcache_reduce.sv
utm_lcache_update.sv
utm_lcache_events.sv
utm_lcache_fence.sv
utm_lcache_retry.sv
utm_lcache.sv
