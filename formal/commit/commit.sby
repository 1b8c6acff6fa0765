# =============================================================================
# commit.sby : proofs of the record order
# =============================================================================

[tasks]
order    order
record   record
cover    cover

[options]
order: mode bmc
order: depth 24
record: mode prove
cover: mode cover
cover: depth 30

[engines]
order: abc bmc3
record: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --single-unit --top tol_commit_formal check.svh tol_pkg.sv tol_commit_stubs.sv tol_commit_mask.sv tol_commit.sv tol_commit_formal.sv
setundef -undriven -anyseq
prep -top tol_commit_formal

[file check.svh]
order:   `define CHECK_ORDER
record:  `define CHECK_RECORD
cover:   `define COVER_RECORD

[files]
../../rtl/tol_pkg.sv
tol_commit_stubs.sv
../../rtl/tol_commit_mask.sv
../../rtl/tol_commit.sv
tol_commit_formal.sv
