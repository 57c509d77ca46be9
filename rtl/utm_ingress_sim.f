-F utm_ingress.f
utm_reset_seen.sv
utm_ingress_checker.sv
