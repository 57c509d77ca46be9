-F utm_ingress.f
utm_ingress_checker.sv
