// =============================================================================
// lint_waivers.vlt : Verilator waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds sizes for every unit; each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/bdz_pkg.sv"

// Selector functions take the whole sector address and return one field of it.
lint_off -rule UNUSEDSIGNAL -file "*/bdz_pkg.sv" -match "*function variable*saddr*"

// The field name near is a keyword only of old segmented-memory C++ dialects;
// the generated model compiles with it.
lint_off -rule SYMRSVDWORD -file "*/bdz_*pkg.sv" -match "*near*"
