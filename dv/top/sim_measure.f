// Simulation list of the measure build
-F $RTL_DIR/build_measure.f
-F $RTL_DIR/utm_checkers.f
utm_perf_probe.sv
utm_lcache_view.sv
