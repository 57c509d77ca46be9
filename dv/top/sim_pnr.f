// Simulation list of the pnr build
-F $RTL_DIR/build_pnr.f
-F $RTL_DIR/utm_checkers.f
utm_lcache_view.sv
