utm_pkg.sv
-F utm_ram.f
utm_first_set.sv
utm_csr_pkg.sv
utm_csr_owner.sv
utm_csr_errors.sv
utm_csr_counters.sv
utm_csr.sv
