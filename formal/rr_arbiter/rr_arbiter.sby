# =============================================================================
# rr_arbiter.sby : proofs of the round-robin arbiter
# =============================================================================

[tasks]
one_grant_n4         one_grant         n4
grant_requested_n4   grant_requested   n4
grant_index_n4       grant_index       n4
wait_bound_n4        wait_bound        n4
one_grant_n3         one_grant         n3
grant_requested_n3   grant_requested   n3
grant_index_n3       grant_index       n3
wait_bound_n3        wait_bound        n3

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --single-unit --top tol_rr_arbiter_formal check.svh tol_rr_arbiter.sv tol_rr_arbiter_formal.sv
prep -top tol_rr_arbiter_formal

[file check.svh]
one_grant:       `define CHECK_ONE_GRANT
grant_requested: `define CHECK_GRANT_REQUESTED
grant_index:     `define CHECK_GRANT_INDEX
wait_bound:      `define CHECK_WAIT_BOUND
n4:              `define FORMAL_NREQ 4
n3:              `define FORMAL_NREQ 3

[files]
../../rtl/tol_rr_arbiter.sv
tol_rr_arbiter_formal.sv
