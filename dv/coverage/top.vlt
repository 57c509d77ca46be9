// ============================================================================
// top.vlt
// Coverage settings of the top-level models
// ============================================================================

`verilator_config

// The pair matrices of the window hold one process per pair of entries, 2,701
// of each kind, which made up 70% of the coverage points of a top-level model
// and most of its build time. The same file is counted in full by the window's
// unit benches, which hold the same number of entries.
coverage_off -file "*/utm_order_deps.sv"
