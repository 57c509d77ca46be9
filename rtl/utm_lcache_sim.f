// Leaf cache with its checker
-F utm_lcache.f
utm_reset_seen.sv
utm_lcache_checker.sv
