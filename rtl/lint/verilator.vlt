// =============================================================================
// verilator.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// RAM wrappers: macro columns past WIDTH are padding and their read bits are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tm_ram_*.v" -match "*'rd_sel'*"
