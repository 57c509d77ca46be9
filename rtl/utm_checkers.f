// Checkers bound into the design, simulation only
utm_reset_seen.sv
utm_ram_1rw_checker.sv
utm_ram_1r1w_checker.sv
utm_reset_sync_checker.sv
utm_ingress_checker.sv
utm_order_checker.sv
utm_alloc_checker.sv
utm_lcache_checker.sv
utm_level_checker.sv
utm_root_checker.sv
utm_csr_checker.sv
utm_csr_counters_checker.sv
utm_axim_checker.sv
utm_evq_checker.sv
utm_sweep_checker.sv
