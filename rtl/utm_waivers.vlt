// ============================================================================
// utm_waivers.vlt
// Lint waivers, each with its reason
// ============================================================================

`verilator_config

// None at present. Each waiver names the rule, the file and the message
// text it covers, and a comment above it gives the reason.
