// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package holds limits and field positions for every unit, and a build
// of one unit leaves the others' constants unused.
lint_off -rule UNUSEDPARAM -file "*/tol_pkg.sv"

// The last macro column of a RAM wrapper can be wider than the word, and its
// spare read bits have no load.
lint_off -rule UNUSEDSIGNAL -file "*/tol_ram_1r1w.sv" -match "*'tile_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/tol_ram_1p.sv" -match "*'tile_data'*"
