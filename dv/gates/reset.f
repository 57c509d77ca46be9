// Reset bench of the d4l2 netlist
+define+UTM_D=4
+define+UTM_LEVELS=2
+define+UTM_PORTS=8
+define+UTM_OWNERS=64
+define+UTM_CACHE_BLOCKS=64
-F cells.f
../../rtl/utm_pkg.sv
tb_utm_gates_reset.sv
