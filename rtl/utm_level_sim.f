// Heap level with its assertions
-F utm_level.f
utm_ram_1r1w_checker.sv
utm_reset_seen.sv
utm_level_checker.sv
