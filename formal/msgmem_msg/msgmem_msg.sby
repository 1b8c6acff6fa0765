# =============================================================================
# msgmem_msg.sby : proofs of the message word memory
# =============================================================================

[tasks]
latest_w4   latest   w4   pdr
latest_w8   latest   w8   bmc

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 16

[engines]
pdr: abc pdr
bmc: abc bmc3

[script]
read_slang -D SYNTHESIS --single-unit --top tol_msgmem_msg_formal check.svh tol_pkg.sv tol_ram_1p.sv tol_msgmem_msg.sv tol_msgmem_msg_formal.sv
prep -top tol_msgmem_msg_formal
memory_map

[file check.svh]
latest:  `define CHECK_LATEST
w4:      `define FORMAL_MSG_WORDS 4
w8:      `define FORMAL_MSG_WORDS 8

[files]
../../rtl/tol_pkg.sv
../../rtl/tol_ram_1p.sv
../../rtl/tol_msgmem_msg.sv
tol_msgmem_msg_formal.sv
