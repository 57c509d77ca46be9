utm_pkg.sv
utm_csr.sv
