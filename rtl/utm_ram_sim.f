-F utm_ram.f
utm_ram_1rw_checker.sv
utm_ram_1r1w_checker.sv
utm_reset_sync_checker.sv
