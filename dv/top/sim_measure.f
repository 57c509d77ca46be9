// Simulation list of the measure build
-F ../../rtl/build_measure.f
-F ../../rtl/utm_checkers.f
utm_perf_probe.sv
utm_lcache_view.sv
