utm_pkg.sv
utm_axim_slice.sv
utm_axim.sv
