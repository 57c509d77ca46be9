// Simulation list of the pnr build
-F ../../rtl/build_pnr.f
-F ../../rtl/utm_checkers.f
utm_lcache_view.sv
