// Simulation list of the d64l3 build
-F ../../rtl/build_d64l3.f
-F ../../rtl/utm_checkers.f
utm_lcache_view.sv
