// RAM and reset wrappers with their macro tiling
utm_ram_pkg.sv
utm_ram_1rw_macro.sv
utm_ram_1r1w_macro.sv
utm_ram_1rw_tiles.sv
utm_ram_1r1w_tiles.sv
utm_ram_1rw.sv
utm_ram_1r1w.sv
utm_reset_sync.sv
