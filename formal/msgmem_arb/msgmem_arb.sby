# =============================================================================
# msgmem_arb.sby : proofs of the message memory bank arbiter
# =============================================================================

[tasks]
bank_exclusive_l4   bank_exclusive   l4   pdr
exactly_once_l4     exactly_once     l4   pdr
wait_bound_l4       wait_bound       l4   kind
held_l4             held             l4   pdr
log_l4              log              l4   pdr
bank_exclusive_l2   bank_exclusive   l2   pdr
exactly_once_l2     exactly_once     l2   pdr
wait_bound_l2       wait_bound       l2   kind
held_l2             held             l2   pdr
log_l2              log              l2   pdr

[options]
mode prove
kind: depth 8

[engines]
pdr:  abc pdr
kind: smtbmc yices

[script]
read_slang -D SYNTHESIS --single-unit --top tol_msgmem_arb_formal check.svh tol_pkg.sv tol_msgmem_pkg.sv tol_rr_arbiter.sv tol_msgmem_arb.sv tol_msgmem_arb_formal.sv
prep -top tol_msgmem_arb_formal

[file check.svh]
bank_exclusive:  `define CHECK_BANK_EXCLUSIVE
exactly_once:    `define CHECK_EXACTLY_ONCE
wait_bound:      `define CHECK_WAIT_BOUND
held:            `define CHECK_HELD
log:             `define CHECK_LOG
l4:              `define FORMAL_NLANE 4
l2:              `define FORMAL_NLANE 2

[files]
../../rtl/tol_pkg.sv
../../rtl/tol_msgmem_pkg.sv
../../rtl/tol_rr_arbiter.sv
../../rtl/tol_msgmem_arb.sv
tol_msgmem_arb_formal.sv
