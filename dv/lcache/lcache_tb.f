// Leaf cache testbench
-F $RTL_DIR/utm_lcache_sim.f
tb_utm_lcache.sv
