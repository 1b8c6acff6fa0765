# =============================================================================
# iterctl.sby : proofs of the window cycle budget
# =============================================================================

[tasks]
settle       settle
settle_osd   settle
tail         tail
cover        cover

[options]
settle: mode bmc
settle: depth 40
tail: mode prove
tail: depth 4
cover: mode cover
cover: depth 40

[engines]
settle: abc bmc3
tail: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --single-unit --top tol_iterctl_formal check.svh tol_pkg.sv tol_iterctl_budget.sv tol_iterctl_measure.sv tol_iterctl.sv tol_iterctl_formal.sv
prep -top tol_iterctl_formal

[file check.svh]
settle:      `define CHECK_SETTLE
settle_osd:  `define OSD_ON
tail:        `define CHECK_TAIL
cover:       `define COVER_OSD
cover:       `define OSD_ON

[files]
../../rtl/tol_pkg.sv
../../rtl/tol_iterctl_budget.sv
../../rtl/tol_iterctl_measure.sv
../../rtl/tol_iterctl.sv
tol_iterctl_formal.sv
