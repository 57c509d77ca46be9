-F utm_axim.f
utm_reset_seen.sv
utm_axim_checker.sv
