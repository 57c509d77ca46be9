utm_pkg.sv
utm_ram_pkg.sv
utm_ram_1r1w_macro.sv
utm_ram_1r1w_tiles.sv
utm_ram_1r1w.sv
utm_first_set.sv
utm_evq_buffer.sv
utm_evq_moderate.sv
utm_evq_drain.sv
utm_evq_prod.sv
utm_evq_write.sv
utm_evq_cons.sv
utm_evq.sv
