// Owner flush and rebuild walks
utm_pkg.sv
utm_sweep.sv
