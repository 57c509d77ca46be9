// Simulation list of the d4l2 build
-F $RTL_DIR/build_d4l2.f
-F $RTL_DIR/utm_checkers.f
utm_lcache_view.sv
