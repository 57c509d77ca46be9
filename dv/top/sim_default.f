// Simulation list of the default build
-F $RTL_DIR/build_default.f
-F $RTL_DIR/utm_checkers.f
utm_lcache_view.sv
