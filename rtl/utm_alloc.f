utm_pkg.sv
-F utm_ram.f
utm_first_set.sv
utm_alloc_count.sv
utm_alloc_stash.sv
utm_alloc.sv
