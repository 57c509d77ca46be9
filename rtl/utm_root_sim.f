// Root with its assertions
-F utm_root.f
utm_reset_seen.sv
utm_root_checker.sv
