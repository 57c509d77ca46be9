// ============================================================================
// utm_waivers.vlt
// Lint waivers, each with its reason
// ============================================================================

`verilator_config

// Each waiver names the rule, the file and the message it covers, and the
// comment above it gives the reason.

// The synchronized reset is sampled at the clock by checkers and assertions,
// which are simulation only. The logic uses it as an asynchronous reset alone.
lint_off -rule SYNCASYNCNET -file "*/utm_reset_sync.sv" -match "*u_reset_sync.out_q*"

// Checkers take whole unit payloads and assert on some of their fields, so
// the remaining bits of those ports are unused by design.
lint_off -rule UNUSEDSIGNAL -file "*/utm_*_checker.sv"

// The allocator checker keeps a reference fence bit for every leaf block, and
// its reset fills 32,768 bits at the default build. Simulation only.
lint_off -rule WIDTHCONCAT -file "*/utm_alloc_checker.sv" -match "*Replication of more that*"

// LEAF_BASE is 4 KiB aligned, so the leaf cache adds only its bits from bit
// 12 up to a block's offset, and the low bits of the argument go unused.
lint_off -rule UNUSEDSIGNAL -file "*/utm_lcache_pkg.sv" -match "*'base'*"
