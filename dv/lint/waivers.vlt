// ============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// ============================================================================
`verilator_config


// The input rules of the read unit keep one checker per driving unit in one file
lint_off -rule DECLFILENAME -file "*/cvh_mem_rd_env_chk.sv"
