-F utm_csr.f
utm_reset_seen.sv
utm_csr_checker.sv
