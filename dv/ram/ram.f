-F ../../rtl/utm_ram_sim.f
tb_utm_ram_1rw.sv
tb_utm_ram_1r1w.sv
tb_utm_reset_sync.sv
