-F utm_evq.f
utm_evq_checker.sv
