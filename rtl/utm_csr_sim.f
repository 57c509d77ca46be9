-F utm_csr.f
utm_csr_checker.sv
