// ============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// ============================================================================
`verilator_config

