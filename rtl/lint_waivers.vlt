// =============================================================================
// lint_waivers.vlt : Verilator waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds sizes for every unit; each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/bdz_pkg.sv"
