// Root, time base and pop gate
utm_pkg.sv
utm_first_set.sv
utm_level_tree.sv
utm_root.sv
utm_root_descent.sv
utm_root_walk.sv
utm_root_enum.sv
