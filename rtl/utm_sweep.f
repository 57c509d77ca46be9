// Owner flush and rebuild walks
utm_pkg.sv
utm_first_set.sv
utm_sweep.sv
