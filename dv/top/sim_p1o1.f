// Simulation list of the p1o1 build
-F ../../rtl/build_p1o1.f
-F ../../rtl/utm_checkers.f
utm_lcache_view.sv
