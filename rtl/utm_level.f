// Heap level with its comparator tree
utm_pkg.sv
-F utm_ram.f
utm_level_tree.sv
utm_level.sv
