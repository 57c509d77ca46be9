// Simulation list of the default build
-F ../../rtl/build_default.f
-F ../../rtl/utm_checkers.f
utm_lcache_view.sv
