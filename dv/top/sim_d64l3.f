// Simulation list of the d64l3 build
-F $RTL_DIR/build_d64l3.f
-F $RTL_DIR/utm_checkers.f
utm_lcache_view.sv
