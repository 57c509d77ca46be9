// Simulation list of the p1o1 build
-F $RTL_DIR/build_p1o1.f
-F $RTL_DIR/utm_checkers.f
utm_lcache_view.sv
