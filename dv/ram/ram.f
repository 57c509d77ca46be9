// RTL_DIR comes from the simulator rules, so that a copy of the RTL can be tested
-F $RTL_DIR/utm_ram_sim.f
tb_utm_ram_1rw.sv
tb_utm_ram_1r1w.sv
tb_utm_reset_sync.sv
