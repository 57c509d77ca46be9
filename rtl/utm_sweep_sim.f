// Sweep with its assertions
-F utm_sweep.f
utm_reset_seen.sv
utm_sweep_checker.sv
