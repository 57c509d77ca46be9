// Leaf cache with its checker
-F utm_lcache.f
utm_lcache_checker.sv
