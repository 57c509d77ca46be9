-F utm_csr.f
utm_ram_1r1w_checker.sv
utm_reset_seen.sv
utm_csr_checker.sv
utm_csr_counters_checker.sv
