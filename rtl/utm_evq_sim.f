-F utm_evq.f
utm_reset_seen.sv
utm_evq_checker.sv
