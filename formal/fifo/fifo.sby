# =============================================================================
# fifo.sby : proofs of the synchronous FIFO
# =============================================================================

[tasks]
flags_d4          flags          d4
no_duplicate_d4   no_duplicate   d4
no_loss_d4        no_loss        d4
order_d4          order          d4
hold_d4           hold           d4
flags_d3          flags          d3
no_duplicate_d3   no_duplicate   d3
no_loss_d3        no_loss        d3
order_d3          order          d3
hold_d3           hold           d3
flags_d1          flags          d1
no_duplicate_d1   no_duplicate   d1
no_loss_d1        no_loss        d1
order_d1          order          d1
hold_d1           hold           d1

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --single-unit --top tol_fifo_formal check.svh tol_fifo.sv tol_fifo_formal.sv
prep -top tol_fifo_formal

[file check.svh]
flags:         `define CHECK_FLAGS
no_duplicate:  `define CHECK_NO_DUPLICATE
no_loss:       `define CHECK_NO_LOSS
order:         `define CHECK_ORDER
hold:          `define CHECK_HOLD
d4:            `define FORMAL_DEPTH 4
d3:            `define FORMAL_DEPTH 3
d1:            `define FORMAL_DEPTH 1

[files]
../../rtl/tol_fifo.sv
tol_fifo_formal.sv
