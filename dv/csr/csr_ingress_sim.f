// Registers with the command ingress, simulation only
$RTL_DIR/utm_pkg.sv
$RTL_DIR/utm_ingress_pkg.sv
$RTL_DIR/utm_ingress_fifo.sv
$RTL_DIR/utm_ingress_wrr.sv
$RTL_DIR/utm_ingress_rob.sv
$RTL_DIR/utm_ingress.sv
$RTL_DIR/utm_csr.sv
$RTL_DIR/utm_reset_seen.sv
$RTL_DIR/utm_ingress_checker.sv
$RTL_DIR/utm_csr_checker.sv
utm_csr_ingress_bench.sv
