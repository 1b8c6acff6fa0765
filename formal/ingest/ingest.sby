# =============================================================================
# ingest.sby : proofs of the round stream
# =============================================================================

[tasks]
rounds   rounds
noise    noise

[options]
mode bmc
rounds: depth 14
noise: depth 16

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --single-unit --top tol_ingest_formal check.svh tol_pkg.sv tol_fifo.sv tol_ram_1r1w.sv fakeregfile_32x46.sv tol_ingest_items.sv tol_ingest_ring.sv tol_ingest.sv tol_ingest_formal.sv
prep -top tol_ingest_formal

[file check.svh]
rounds:  `define CHECK_ROUNDS
`define STEADY_INGEST
noise:   `define CHECK_NOISE

[files]
../../rtl/tol_pkg.sv
../../rtl/tol_fifo.sv
../../rtl/tol_ram_1r1w.sv
fakeregfile_32x46.sv
../../rtl/tol_ingest_items.sv
../../rtl/tol_ingest_ring.sv
../../rtl/tol_ingest.sv
tol_ingest_formal.sv
