-F utm_alloc.f
utm_ram_1r1w_checker.sv
utm_reset_seen.sv
utm_alloc_checker.sv
