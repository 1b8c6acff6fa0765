// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package holds limits and field positions for every unit, and a build
// of one unit leaves the others' constants unused.
lint_off -rule UNUSEDPARAM -file "*/tol_pkg.sv"
