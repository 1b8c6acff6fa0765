# =============================================================================
# iterctl.sby : proofs of the window cycle budget
# =============================================================================

[tasks]
settle   settle

[options]
settle: mode bmc
settle: depth 40

[engines]
settle: abc bmc3

[script]
read_slang -D SYNTHESIS --single-unit --top tol_iterctl_formal check.svh tol_pkg.sv tol_iterctl_budget.sv tol_iterctl.sv tol_iterctl_formal.sv
prep -top tol_iterctl_formal

[file check.svh]
settle:  `define CHECK_SETTLE

[files]
../../rtl/tol_pkg.sv
../../rtl/tol_iterctl_budget.sv
../../rtl/tol_iterctl.sv
tol_iterctl_formal.sv
