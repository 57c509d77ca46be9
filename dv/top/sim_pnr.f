// Simulation list of the pnr build
-F ../../rtl/build_pnr.f
-F ../../rtl/utm_checkers.f
