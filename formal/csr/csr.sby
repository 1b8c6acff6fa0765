# =============================================================================
# csr.sby : proofs of the table swap point
# =============================================================================

[tasks]
swap     swap
bus_hold bus_hold
cover    cover

[options]
swap: mode prove
bus_hold: mode prove
cover: mode cover
cover: depth 20

[engines]
swap: abc pdr
bus_hold: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --single-unit --top tol_csr_formal check.svh tol_pkg.sv tol_fifo.sv tol_crc32.sv tol_csr_counters.sv tol_csr_table.sv tol_csr_regs.sv tol_csr.sv tol_csr_formal.sv
prep -top tol_csr_formal

[file check.svh]
swap:    `define CHECK_SWAP
bus_hold: `define CHECK_BUS_HOLD
cover:   `define COVER_SWAP

[files]
../../rtl/tol_pkg.sv
../../rtl/tol_fifo.sv
../../rtl/tol_crc32.sv
../../rtl/tol_csr_counters.sv
../../rtl/tol_csr_table.sv
../../rtl/tol_csr_regs.sv
../../rtl/tol_csr.sv
tol_csr_formal.sv
