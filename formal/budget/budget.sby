# =============================================================================
# budget.sby : proofs of the iteration budget check
# =============================================================================

[tasks]
valid          valid          flag
iter_flag      iter_flag      flag
restart_flag   restart_flag   flag
iter_fits      iter_fits      fits
restart_fits   restart_fits   fits
osd_flag       osd_flag       flag
osd_fits       osd_fits       fits
write_phase    write_phase
cover          cover

[options]
flag: mode prove
flag: depth 6
fits: mode prove
fits: depth 6
write_phase: mode prove
write_phase: depth 12
cover: mode cover
cover: depth 10

[engines]
flag: smtbmc yices
fits: smtbmc bitwuzla
write_phase: smtbmc yices
cover: smtbmc yices

[script]
~write_phase: read_slang -D SYNTHESIS --single-unit --top tol_iterctl_budget_formal check.svh tol_pkg.sv tol_iterctl_budget.sv tol_iterctl_budget_formal.sv
~write_phase: prep -top tol_iterctl_budget_formal
write_phase: read_slang -D SYNTHESIS --single-unit --top tol_iterctl_measure_formal tol_pkg.sv tol_iterctl_measure.sv tol_iterctl_measure_formal.sv
write_phase: prep -top tol_iterctl_measure_formal

[file check.svh]
valid:         `define CHECK_VALID
iter_flag:     `define CHECK_ITER_FLAG
restart_flag:  `define CHECK_RESTART_FLAG
iter_fits:     `define CHECK_ITER_FITS
restart_fits:  `define CHECK_RESTART_FITS
osd_flag:      `define CHECK_OSD_FLAG
osd_fits:      `define CHECK_OSD_FITS
cover:         `define COVER_BUDGET

[files]
../../rtl/tol_pkg.sv
../../rtl/tol_iterctl_budget.sv
../../rtl/tol_iterctl_measure.sv
tol_iterctl_budget_formal.sv
tol_iterctl_measure_formal.sv
