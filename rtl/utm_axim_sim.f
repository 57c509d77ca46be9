-F utm_axim.f
utm_axim_checker.sv
