// Root with its assertions
-F utm_root.f
utm_root_checker.sv
