# =============================================================================
# window.sby : proofs of the window sequence
# =============================================================================

[tasks]
order    order
range    range
tag      tag
swap     swap
cover    cover

[options]
order: mode bmc
order: depth 36
range: mode bmc
range: depth 20
tag: mode bmc
tag: depth 16
swap: mode prove
cover: mode cover
cover: depth 22

[engines]
order: abc bmc3
range: abc bmc3
tag: abc bmc3
swap: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --single-unit --top tol_window_formal check.svh tol_pkg.sv tol_window_rounds.sv tol_window_start.sv tol_window_stubs.sv tol_window.sv tol_window_formal.sv
setundef -undriven -anyseq
prep -top tol_window_formal

[file check.svh]
order:   `define CHECK_ORDER
range:   `define CHECK_RANGE
tag:     `define CHECK_TAG
swap:    `define CHECK_SWAP
cover:   `define COVER_WINDOW

[files]
../../rtl/tol_pkg.sv
../../rtl/tol_window_rounds.sv
../../rtl/tol_window_start.sv
../../rtl/tol_window.sv
tol_window_stubs.sv
tol_window_formal.sv
