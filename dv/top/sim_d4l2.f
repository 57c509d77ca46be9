// Simulation list of the d4l2 build
-F ../../rtl/build_d4l2.f
-F ../../rtl/utm_checkers.f
utm_lcache_view.sv
