# =============================================================================
# osd.sby : proofs of the OSD elimination result
# =============================================================================

[tasks]
solve_v4c6        solve        v4c6
unsolvable_v4c6   unsolvable   v4c6
solve_v5c8        solve        v5c8
cover_v5c8        cover        v5c8

[options]
solve: mode prove
unsolvable: mode prove
cover: mode cover
v4c6: depth 24
v5c8: depth 29

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --single-unit --top tol_osd_elim_formal check.svh tol_pkg.sv tol_osd_elim.sv tol_osd_elim_formal.sv
prep -top tol_osd_elim_formal

[file check.svh]
solve:       `define CHECK_SOLVE
unsolvable:  `define CHECK_UNSOLVABLE
cover:       `define COVER_ELIM
v4c6:        `define FORMAL_VARS 4
v4c6:        `define FORMAL_CHECKS 6
v5c8:        `define FORMAL_VARS 5
v5c8:        `define FORMAL_CHECKS 8

[files]
../../rtl/tol_pkg.sv
../../rtl/tol_osd_elim.sv
tol_osd_elim_formal.sv
