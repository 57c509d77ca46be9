// ============================================================================
// public_signals.vlt
// Internal signals that the benches read through VPI
// ============================================================================

`verilator_config

// Only the top level is made public by default. The leaf cache tests, the
// ingress tests and the performance tests watch pipeline signals of these
// modules, and the perf probe holds the counters that the performance tests
// read.
public_flat_rd -module "utm_ingress" -var "rob_full"
public_flat_rd -module "utm_lcache" -var "*"
public_flat_rd -module "utm_lcache_mshr" -var "wait_valid_q"
public_flat_rd -module "utm_lcache_mshr" -var "state_q"
public_flat_rd -module "utm_lcache_mshr" -var "block_q"
public_flat_rd -module "utm_lcache_mshr" -var "give_join"
public_flat_rd -module "utm_lcache_tags" -var "line_protect_q"
public_flat_rd -module "utm_root" -var "*"
public_flat_rd -module "utm_root_walk" -var "*"
public_flat_rd -module "utm_perf_probe" -var "*"

// The register bench writes the error counter near its limit to test the
// saturation in a few cycles.
public_flat_rw -module "utm_csr_errors" -var "error_count_q"
