// ============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// ============================================================================
`verilator_config

// At reduced tracker counts the snoop filter builds a report htid from the
// tracker number and the kind alone, which the field zero-extends. The value
// is exact and nothing is cut, so the expansion is waived in that file only
// until its report writes the padding out.
lint_off -rule WIDTHEXPAND -file "*rtl/slice/cvh_sf.v" -match "Operator ASSIGN expects 8 bits on the Assign RHS, but Assign RHS*s REPLICATE generates *"
