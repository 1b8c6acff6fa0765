<!-- ======================================================================= -->
<!-- README.md : formal proofs of the FIFO and the arbiters                   -->
<!-- ======================================================================= -->

# Formal proofs

## 1 Design

The proofs cover the three blocks whose failures simulation finds least
easily: the synchronous FIFO (`tol_fifo`), the round-robin arbiter
(`tol_rr_arbiter`) and the message memory bank arbiter (`tol_msgmem_arb`),
which splits a slot with bank conflicts into subsets. Each block has a
harness in `formal/<unit>/` that instantiates the unchanged RTL file, drives
every input freely under the assumptions of section 3, keeps the history the
properties need in helper registers, and states each property as an
immediate assertion. One SymbiYosys task proves one property at one
parameter set. Every result in section 4 is an unbounded proof, by `abc pdr`
or, for the wait bound of `tol_msgmem_arb`, by k-induction of depth 8 with
two strengthening assertions (a bank with lanes left is used in every
subset, and the lanes already served on a bank equal the subset index),
which are proven in the same task. The RTL is read with `SYNTHESIS` defined, so the concurrent
assertions of the RTL are not part of these proofs.

Each property is written a second time as concurrent SVA in the assertion
section at the end of its RTL module. Those assertions run in every
Verilator testbench that instantiates the module (`--assert`), at the
parameters of that testbench, and are checked by `make lint`.

## 2 Running

`make formal` runs `formal/run.sh`, which runs every task of every
`formal/<unit>/<unit>.sby` and then every deliberate fault of
`formal/faults.tsv`. It prints one line per task, with its result, the proof
kind and the time, and exits non-zero when a proof does not end in PASS, a
fault does not end in FAIL, a tool is missing or a task errs or times out
(240 s per task). Two tasks run in parallel (`FORMAL_JOBS`).

## 3 Assumptions

The harnesses constrain the inputs as follows.

| Unit             | Assumption                                                                 |
|------------------|----------------------------------------------------------------------------|
| every unit       | reset is asserted in the first cycle, and may be asserted again at any time |
| `tol_fifo`       | two tag values A and B differ, each enters at most once between flushes, A before B |
| `tol_msgmem_arb` | a valid lane names a bank below NBANK                                       |

The bank assumption is needed because bank numbers are `BANK_W` bits wide
for the full-size instance (64 banks), so a small instance would otherwise
see banks it does not have. `p_bank_in_range` checks the same rule in
simulation. Every other input, including `i_flush`, the operation kind and
the lane addresses, is free in every cycle.

## 4 Results

The following table lists the properties, their SVA counterparts and the
result of `make formal`. Parameters are given by task suffix: `d4`, `d3`,
`d1` are FIFO depths (WIDTH 2), `n4`, `n3` requester counts, `l4`, `l2` lane
counts (NBANK equal to NLANE).

| Property | Unit | Parameters | Statement | SVA in RTL | Proof | Result |
|---|---|---|---|---|---|---|
| flags | `tol_fifo` | d4, d3, d1 | `o_level`, `o_valid` and `o_ready` follow a reference count of accepted items | `a_flags`, `a_no_overflow` | unbounded | PASS |
| no_duplicate | `tol_fifo` | d4, d3, d1 | a tag leaves at most once and only after it entered | `a_no_duplicate` | unbounded | PASS |
| no_loss | `tol_fifo` | d4, d3, d1 | a tag with nothing ahead of it is presented at the output | `a_no_loss` | unbounded | PASS |
| order | `tol_fifo` | d4, d3, d1 | B never leaves before A | `a_order` | unbounded | PASS |
| hold | `tol_fifo` | d4, d3, d1 | a stalled output keeps its data | `a_hold_data` | unbounded | PASS |
| one_grant | `tol_rr_arbiter` | n4, n3 | at most one grant | `a_onehot_grant` | unbounded | PASS |
| grant_requested | `tol_rr_arbiter` | n4, n3 | a grant goes only to a requester | `a_grant_requested` | unbounded | PASS |
| grant_index | `tol_rr_arbiter` | n4, n3 | a grant whenever any request is raised, matching `o_grant_index` | `a_grant_index` | unbounded | PASS |
| wait_bound | `tol_rr_arbiter` | n4, n3 | a waiting requester sees at most NREQ - 1 advancing grants to others | `a_wait_bound` | unbounded | PASS |
| bank_exclusive | `tol_msgmem_arb` | l4, l2 | no bank granted to two lanes of a subset, `o_bank_en` and `o_bank_lane` match the grants | `a_bank_exclusive`, `a_bank_route` | unbounded | PASS |
| exactly_once | `tol_msgmem_arb` | l4, l2 | every valid lane of an operation granted exactly once, every accepted operation issued, its subsets back to back, `o_op_ready` low exactly while subsets remain | `a_exactly_once` | unbounded | PASS |
| wait_bound | `tol_msgmem_arb` | l4, l2 | a lane is granted in a subset below the lane count of its bank, and an operation takes exactly the largest bank load in subsets (at most NLANE) | `a_lane_wait`, `a_slot_length`, `a_wait_bound` | unbounded, k-induction depth 8 | PASS |
| held | `tol_msgmem_arb` | l4, l2 | every subset carries the accepted operation unchanged | `a_held` | unbounded | PASS |
| log | `tol_msgmem_arb` | l4, l2 | the log entry of a slot counts its subsets and names the subset of every lane | `a_log` | unbounded | PASS |

`make formal` ran all 33 proof tasks to PASS and all 14 faults of section 5
to FAIL in 141 s with two parallel tasks. The ordering of windows and
records through `tol_commit` and the round numbering of `tol_ingest` have no
proof yet.

## 5 Deliberate faults

Each fault below is a deliberate test bug. `run.sh` applies it as a
one-line change to a copy of the RTL in the build folder and runs one task,
which must find a counterexample. The faults are never part of the RTL. The
last column is the assertion that `make formal` reported. The wait-bound
fault of `tol_msgmem_arb` is caught by a strengthening assertion of the
same task before `a_slot_length`, because the first subset already leaves a
loaded bank idle.

| Fault | Task | Change | Failed assertion |
|---|---|---|---|
| fifo_flags | fifo.flags_d4 | `o_ready` also when full | `a_flags` |
| fifo_no_duplicate | fifo.no_duplicate_d4 | head stays put on a pop of an odd value | `a_no_duplicate_a` |
| fifo_no_loss | fifo.no_loss_d4 | bit 0 of every write cleared | `a_no_loss_a` |
| fifo_order | fifo.order_d4 | second entry presented when two or more are held | `a_order` |
| fifo_hold | fifo.hold_d4 | output read at the tail | `a_hold` |
| rr_one_grant | rr_arbiter.one_grant_n4 | other requesters granted too | `a_one_grant` |
| rr_grant_requested | rr_arbiter.grant_requested_n4 | request ignored in the pick | `a_grant_requested` |
| rr_grant_index | rr_arbiter.grant_index_n4 | `o_grant_valid` tied high | `a_grant_index` |
| rr_wait_bound | rr_arbiter.wait_bound_n4 | priority pointer never moves | `g_wait[2].a_wait_bound` |
| arb_bank_exclusive | msgmem_arb.bank_exclusive_l4 | a lane requests every bank from its own upward | `a_bank_enable` |
| arb_exactly_once | msgmem_arb.exactly_once_l4 | a grant clears the neighbouring lane | `a_once` |
| arb_wait_bound | msgmem_arb.wait_bound_l4 | one bank served per subset | `g_bank_busy[2].a_bank_busy` (strengthening) |
| arb_held | msgmem_arb.held_l4 | held operation overwritten while busy | `a_held` |
| arb_log | msgmem_arb.log_l4 | every lane logged with the last subset | `g_log[0].a_log_subset` |
