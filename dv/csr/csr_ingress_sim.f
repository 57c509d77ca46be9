// Registers with the command ingress, simulation only
$RTL_DIR/utm_pkg.sv
$RTL_DIR/utm_ingress_pkg.sv
$RTL_DIR/utm_ingress_fifo.sv
$RTL_DIR/utm_ingress_wrr.sv
$RTL_DIR/utm_ingress_rob.sv
$RTL_DIR/utm_ingress.sv
$RTL_DIR/utm_ram_pkg.sv
$RTL_DIR/utm_ram_1r1w_macro.sv
$RTL_DIR/utm_ram_1r1w_tiles.sv
$RTL_DIR/utm_ram_1r1w.sv
$RTL_DIR/utm_first_set.sv
$RTL_DIR/utm_csr_pkg.sv
$RTL_DIR/utm_csr_owner.sv
$RTL_DIR/utm_csr_errors.sv
$RTL_DIR/utm_csr_counters.sv
$RTL_DIR/utm_csr.sv
$RTL_DIR/utm_reset_seen.sv
$RTL_DIR/utm_ingress_checker.sv
$RTL_DIR/utm_csr_checker.sv
$RTL_DIR/utm_csr_counters_checker.sv
utm_csr_ingress_bench.sv
