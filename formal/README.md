<!-- ======================================================================= -->
<!-- README.md : formal proofs of ordering, swaps, budgets and arbiters      -->
<!-- ======================================================================= -->

# Formal proofs

## 1 Design

The proofs cover what simulation finds least easily: the synchronous FIFO
(`tol_fifo`), the round-robin arbiter (`tol_rr_arbiter`), the message memory
bank arbiter (`tol_msgmem_arb`), the message word memory
(`tol_msgmem_msg`), the order in which rounds are committed
(`tol_window`, `tol_commit`), the table swap point (`tol_csr`, `tol_window`)
and the iteration controller's end of window (`tol_iterctl`). Each block has
a harness in `formal/<unit>/` that instantiates the unchanged RTL file,
drives every input freely under the assumptions of section 3, keeps the
history the properties need in helper registers, and states each property
as an immediate assertion. One SymbiYosys task proves one property at one
parameter set. The RTL is read with `SYNTHESIS` defined, so the concurrent
assertions of the RTL are not part of these proofs.

The small size is an 8-qubit code (N_MAX 8, M_MAX 8, K_MAX 4), W up to 3
and two lanes (NLANE 2) for `tol_window`, which is the size the requirements
name for the proofs.

The message word memory is proved with one lane at MSG_WORDS 4 and 8 (task
suffix `w4`, `w8`). The harness drives the read stream as the sequencer
does. Slots are read in order from slot 0, and the first iteration of a run
sets a slot count of 2 to MSG_WORDS that every later iteration of the run
repeats. A read of slot 0 marked first of its run starts a new run, at the
end of an iteration or cutting one at any slot. The write stream replays the
slots read, in order, each over one or more subsets with free lane data. On
both streams the lone last slot of an odd iteration comes after a cycle
without a slot. A slot read outside the first iteration of its run must have
been written by the previous iteration, and at most 2 MSG_WORDS - 2 slots
are read and not yet written. Reads, writes, reset and flush are otherwise
free in every cycle. The property `latest` is that R_old of such a read,
at the read output four cycles after the pop, is the word last written to
its slot (`a_latest`). It covers the pairing of the write buffer, the drop
of the orphan first word of a cut iteration, the realignment at a new run
and a fetch of a pair whose word still waits in the write buffer.
`latest_w4` is unbounded (abc pdr). At MSG_WORDS 6, abc pdr had not decided
a form of the harness with one subset per slot after 15 minutes, so
`latest_w8` is bounded at depth 16 (abc bmc3), which reaches the check of
the first three reads of the second iteration of an 8-slot run and of
several iterations of shorter runs.

Each property is written a second time as concurrent SVA in the assertion
section at the end of its RTL module. Those assertions run in every
Verilator testbench that instantiates the module (`--assert`), at the
parameters of that testbench, and are checked by `make lint`.

## 2 Running

`make formal` runs `formal/run.sh`, which runs every task of every
`formal/<unit>/<unit>.sby` and then every deliberate fault of
`formal/faults.tsv`. It prints one line per task, with its result, the proof
kind and the time, and exits non-zero when a proof does not end in PASS, a
fault does not end in FAIL on an assertion that its row of section 9
accepts, a tool is missing or a task errs or times out (1,800 s per task,
because the two bounded `tol_ingest` tasks took 223 s and more than 240 s on
a machine loaded by the rest of CI). Two tasks run in parallel
(`FORMAL_JOBS`), and one in CI on a machine of fewer than eight cores.
`FORMAL_UNITS` (for example `FORMAL_UNITS="rr_arbiter msgmem_arb"`) limits a
run to the proofs and faults of the units listed. A task listed
in `formal/known_failures.tsv` with its assertion and reason is a proof that
fails on a known design problem (section 8): it must end in FAIL on that
assertion, and the run is bad when it passes or fails on another. A task named
`cover` checks that its cover statements are reached within its depth, and
fails when one is not.

## 3 Round order across the units

Round order is proved in pieces, one per unit boundary, because a proof of
the whole chain from `tol_ingest` to the output does not close. Each piece
assumes at its input what the piece before it guarantees at its output.

| Cut | Assumed at the input | Proved at the output |
|---|---|---|
| `tol_ingest` to `tol_window` | a steady configuration that meets section 4.3 of the specification, and a ring head that follows the closed rounds | rounds are created in consecutive ring slots (an opening beat may imply skipped slots as erased rounds), every later beat of a round stays in its slot and reads the round's noise copy, a CLOSE comes only for an open round, and no round is created into a full ring. |
| `tol_window` to `tol_commit` | the item stream above, with the tag of every created round equal to its sequence number, its first item QUIET cycles after the stream starts, a configuration that changes only at an accepted swap, engines that finish only a started window | every header names the first round not yet committed (`window_base_r`, and the tag of that round) and its own number, an ordinary window has W rounds and commits C, a final window commits all its rounds and ends exactly at the drain point, ordinary windows run while more than W rounds up to the drain point remain, a window starts only on closed rounds at the ring head (a loaded final window keeps only its last round), the drain completes only when every round up to its point is committed |
| `tol_commit` to the output | a header is held until taken, words come only while a header is collected and stay inside the geometry | every record belongs to one taken header, no header is taken over an unfinished record, beat 0 carries the header's window number, first-round tag, C, length and final flag, the last beat is the last of the geometry, and `o_record_done` follows it once |

Together these give that every round created after the stream starts is
committed exactly once and in order, through windows of ordinary length, the
final window of a drain and a flush (which clears every piece at once).
Erased rounds enter the chain as `ITEM_ERASED` items or as slots skipped by
an opening beat, and are numbered and committed like any other round.

The window harness replaces `tol_window_store`, `tol_window_load`,
`tol_window_fifo`, `tol_window_readout` and
`tol_window_queue` with stand-ins whose outputs are free
(`tol_window_stubs.sv`), and the commit harness does the same for the mask
RAM (`tol_commit_stubs.sv`). Any behaviour of those blocks is allowed, so the
proofs hold for the real ones, which carry only data and the queue limit.
The stand-ins copy the port lists and must follow port changes. The window
harness gives each round one beat, because further beats of a round only
write the ring and never move the numbering, and holds the LLR, stamp and
erase fields at 0.

## 4 Table swap

The swap is proved at two cuts. `tol_csr` changes the active copy and the
latched configuration only in the cycle of `o_swap_done`, and raises
`o_swap_done` only while the grant is held, assuming that the grant rises
only while a swap is pending and is held until `o_swap_done` (which
`tol_window` guarantees). `tol_window` holds the grant until `i_swap_done`,
is idle in every cycle of the grant and starts no window in a cycle with the
grant, assuming that `i_swap_done` comes only with the grant. So the code
tables of `tol_graph`, W, C and every decoding register latched at the swap
change only between two windows, when no window is loaded, decoding or read
out. The noise copy of a round is set in `tol_ingest` and has no proof yet
(section 8).

A table request of `tol_csr` that its owner has not taken stays on the
table bus unchanged until it is taken, also when a swap is performed while
it waits (`bus_hold`), so a read of the active copy keeps the copy of its
first offer.

## 5 Cycle budget

The iteration controller is proved against an abstract engine: a granted
iteration begins as soon as the previous one has issued and the budget lets
it, issues for 1 to I cycles (I = `CFG_COST.ITER`, 1 to 8 here), and
reports its row count, decision changes and candidate in one cycle at most I
cycles after it began. A restart fix takes 1 to 8 cycles. The queue limit
and backlog move at most once every 8 cycles, so the budget check settles.
The property is that once the engine is quiet (nothing issuing, unreported
or being fixed) the controller begins another iteration or signals done
within 24 cycles. With the rule of section 6.6 of the specification that an
iteration begins only when it ends by the deadline less TAIL, which
`a_iter_fits` checks in simulation, done then comes at most 8 + 24 cycles
after the deadline less TAIL, and TAIL must cover that and the readout.

The abstract engine also runs the post-processing of an unconverged window
when `CFG_ALGO.OSD` is set: the sweep is an iteration like the others,
reported with its sweep flag, and `tol_osd` takes 1 to 8 cycles after the
sweep. The engine is not quiet while `tol_osd` runs, because that run is
bounded by L_osd in simulation (`a_osd_length`), not here. The controller is
built with a post-processing cost of 16 cycles in place of `OSD_COST` (494,
parameter `OSD_CYCLES`), because the cost only moves how far ahead a
deadline must lie for post-processing to fit. The property is proved with
OSD clear (`settle`) and set (`settle_osd`) as two tasks, because one task
over both took over 900 s on a loaded machine. The `cover` task shows a
window that ran post-processing and one that was budget-limited with OSD
set.

The budget arithmetic itself is proved on `tol_iterctl_budget` alone
(`formal/budget/`). The harness drives the cycle number from a counter that
starts anywhere and counts every cycle, leaves the other inputs free, and
assumes only that D - TAIL and Q - TAIL lie within 2^28 cycles of now, where
Q is the queue limit. Every counter keeps its design width (32-bit cycle
numbers, 16-bit lengths, the 5 x 16-bit BACKLOG x STEP product). The
properties are:

1. `o_valid` is high exactly when the inputs have not changed for the last
   four cycles and the current one, and the inputs the pipeline sampled are
   then the current ones,
2. while `o_valid` is high, `o_iter_ok` equals now + I + P + R <= limit,
   `o_restart_ok` equals now + 2 I + 2 P + SETTLE + R <= limit (three write
   phases with post-processing) and `o_osd_ok`
   equals now + L_osd <= limit, with the limit of section 6.6 of the
   specification computed from the inputs the pipeline sampled, L_osd = I +
   P + OSD_SETTLE + OSD_COST, and the reserve R = L_osd when OSD is set and
   0 otherwise,
3. while `o_valid` is high, an allowed iteration ends by D - TAIL less R, an
   allowed restart ends its drain and the first iteration of the new run by
   D - TAIL less R, and an allowed post-processing run ends by D - TAIL.

The write phase P is an input of these proofs. It is measured in
`tol_iterctl_measure` from the cycle in which an iteration's last slot is
accepted, one cycle before the sequencer's issued flag, so an iteration
allowed by property 3 accepts its last slot by D - TAIL and writes last by
D - TAIL + P. The task `write_phase` proves that measurement on
`tol_iterctl_measure` alone. Its harness raises the issued flag in the cycle
after a free acceptance, as `tol_graph_seq` does, names the iterations as
`tol_iterctl` does and leaves every other input free. The property
(`a_write_phase`) is that the write phase covers the span from the
acceptance of every iteration's last slot to its last write, once the write
has had five cycles to reach the output and no swap has reset the
measurement. Strengthening assertions tie the design's issue registers and
running maximum to the harness's own by hierarchical reference, and with
them k-induction with yices closes at depth 12 (191 s of wall time, run alone
with `sby` on a machine with a load average near 20). `abc pdr` without them
had not decided the task after ten minutes.

C_osd enters the post-processing properties as the package constant
`OSD_COST`, so `osd_flag` and `osd_fits` hold at C_osd = 494. That `tol_osd`
ends within C_osd of the sweep is not proved. The unit at 64 variables and
128 checks is far beyond these solvers, and only the elimination's bound of
2 VARS + 2 cycles is proved (section 6). The step bound is checked in
simulation (`a_cost_bound` of `tol_osd`, `a_osd_no_wait` of `tol_bp_engine`
and `a_osd_length` of `tol_iterctl`).

The flags are compared with the formula on the inputs the pipeline sampled,
and property 1 makes these the current inputs in every cycle that the flags
count. In the reference the BACKLOG x STEP product is taken in the cycle of
its inputs and then delayed, so the solver meets one product in the design
and the reference, and the current cycle is written as the cycle of two
cycles ago plus 2, as the pipeline adds it. The properties are proved by
k-induction at depth 6, which covers the four pipeline stages and the
steadiness count, with yices for properties 1 and 2 and bitwuzla for
property 3.

Other set-ups did not decide. bitwuzla left `iter_flag` undecided after four
minutes with the reference on the current inputs, after eight with the
reference on the sampled inputs but a product of delayed inputs, and after
three with the final harness. yices left `iter_flag` and `iter_fits`
undecided after two minutes with the reference on the current inputs,
`iter_flag` after a minute and a half with a product of delayed inputs, and
`iter_fits` and `restart_fits` after a minute and a half with the final
harness. `abc pdr` left `iter_fits` undecided after three minutes. An
earlier harness with the cycle distances held below 2^16 was left undecided
by yices, boolector, bitwuzla and `abc pdr` after five minutes each.

## 6 Post-processing elimination

The elimination array of `tol_osd` is proved on `tol_osd_elim` alone
(`formal/osd/`). The module takes its size as parameters (VARS and CHECKS,
which `tol_osd` passes on from its own parameters of the same names, OSD_VARS
64 and OSD_CHECKS 128 in the decoder), and the proofs use 4 variables by 6
checks (task suffix `v4c6`) and 5 by 8 (`v5c8`).

The harness resets the array and loads it for CHECKS cycles through its
write port, which is the port `tol_osd` uses. Every write is free, so any
row can be written with any bits and right-hand side, any number of times,
and a clear can come in any load cycle. The harness keeps its own copy of
the rows as they are written. The elimination is then started with a free
column count from 0 to VARS, and the write, start and clear inputs stay low
from then on. When `o_done` reports the system consistent, the harness reads
`o_flip` for one column a cycle, as `tol_osd_write` does, and takes as the
flip set the columns below the column count whose `o_flip` is high. Bits in
columns at or above the count are left free, although `tol_osd` writes them
as 0. The properties are:

1. `o_done` comes within 2 VARS + 2 cycles of the start (`a_done_in_time`,
   in every task),
2. when the system is reported consistent, the flip set satisfies every
   loaded row, so the parity of the row AND the flip set equals the row's
   right-hand side (`a_flips_solve`, task `solve`),
3. when the system is reported inconsistent, no assignment of the columns
   below the count satisfies every loaded row (`a_inconsistent_unsolvable`,
   task `unsolvable`), which the harness checks by trying all 2^VARS
   assignments.

At `v4c6` they give together that the result is consistent exactly when the
system of cluster rows has a solution, and that the correction then applied
is one. Property 3 is proved at `v4c6` only, because at `v5c8` bitwuzla had
not decided it after five and a half minutes on a machine with a load
average near 30.

The run has fixed steps. Step 0 is the reset, steps 1 to CHECKS are the
loads, step CHECKS + 1 is the start, `o_done` comes by step CHECKS + 2 VARS
+ 3, and the flip set is read by step CHECKS + 3 VARS + 4 (LAST, which is 22
at `v4c6` and 27 at `v5c8`). Each assertion is checked at one step only, so
no state after LAST can fail it, and k-induction closes at any depth beyond
LAST + 1 (depth 24 and 29). The base case then holds the whole run, and the
proof is complete for one run after a reset. In `tol_osd` a later run
follows a clear, which resets the same registers as the reset. The
registers that neither resets (the pivot search, the pivot row of each
column, the column count and the result) start from free values in the
proof, so one run after a reset stands for every run. A flush during the
run clears the array and sends `tol_osd` back to idle without using the
result, so the proof leaves it out.

The properties do not fix the pivot rule. Every choice among the candidate
rows gives the same pivot columns and the same flip set, so a pivot taken
from another candidate row is no fault of the result, and the first-row rule
of section 6.7 of the specification only fixes the order of work. The tasks
use smtbmc with bitwuzla. With yices the base case of `solve_v4c6` was still
open at step 22 after five minutes.

The properties have no concurrent counterpart in the RTL, because they need
a copy of the loaded rows and the flip of every column, which
`tol_osd_elim` does not hold. Its own assertions check the steps in
simulation instead (`a_pivot_onehot`, `a_column_cleared`, `a_pivot_rows`).

The following table gives the tasks of `formal/osd/` as `make formal`
reported them with two tasks in parallel on a machine with a load average
near 30. Run one after another with `sby`, the four tasks took about 40 s of
processor time together, and each of the four faults of section 9 ended in
FAIL within 8 s in `make formal`.

| Task | Result | Kind | Depth | Time |
|---|---|---|---|---|
| osd.solve_v4c6 | PASS | k-induction, bitwuzla | 24 | 9 s |
| osd.unsolvable_v4c6 | PASS | k-induction, bitwuzla | 24 | 26 s |
| osd.solve_v5c8 | PASS | k-induction, bitwuzla | 29 | 54 s |
| osd.cover_v5c8 | PASS | cover, smtbmc | 29 | 14 s |

## 7 Results

The following table lists the properties, their SVA counterparts and the
result of `make formal`. Parameters are given by task suffix: `d4`, `d3`,
`d1` are FIFO depths (WIDTH 2), `n4`, `n3` requester counts, `l4`, `l2` lane
counts (NBANK equal to NLANE), `v4c6`, `v5c8` variables and checks of
`tol_osd_elim`, `w4`, `w8` slot words of `tol_msgmem_msg` (one lane). A bounded proof states its depth in cycles,
and the cover tasks show what that depth reaches.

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
| latest | `tol_msgmem_msg` | w4, w8 | R_old of a slot read outside the first iteration of its run is the word last written to the slot | `a_read_latest` | unbounded at w4, bounded depth 16 at w8 | PASS |
| order | `tol_window` | small | a header names the first uncommitted round and its own number | `a_window_order` | bounded, depth 36 | PASS |
| range | `tol_window` | small | ordinary and final window lengths and commits, the drain point, windows start on closed rounds at the ring head, the drain completes with every round committed | `a_window_ordinary`, `a_window_final`, `a_drain_covered`, `a_start_ring` | bounded, depth 20 | PASS |
| tag | `tol_window` | small | a header carries the tag of its first round | `a_window_order` | bounded, depth 16 | PASS |
| swap | `tol_window` | small | no window runs or starts while the swap grant is up, and the grant holds until the swap is done | `a_swap_grant`, `a_grant_held`, `a_grant_no_start` | unbounded | PASS |
| cover | `tol_window` | small | a window starts (step 9), its header leaves (11), it is released (13), a drain completes (14), a second header and a final window after an ordinary one leave (20) | | cover, depth 22 | PASS |
| order | `tol_commit` | small | one record per taken header, beat 0 names its window, first round, C, length and final flag | `a_record_pending`, `a_record_one_open`, `a_record_first` | bounded, depth 24 | PASS |
| record | `tol_commit` | small | the last beat is the last of the geometry, and `o_record_done` follows it once | `a_record_last`, `a_record_done` | unbounded | PASS |
| cover | `tol_commit` | small | the first record ends (step 14) and the second ends (28) | | cover, depth 30 | PASS |
| swap | `tol_csr` | small | the active copy and the configuration change only with `o_swap_done`, which comes only while the grant is held | `a_swap_point` | unbounded | PASS |
| cover | `tol_csr` | small | an accepted swap flips the active copy | | cover, depth 20 | PASS |
| bus_hold | `tol_csr` | small | a table request that its owner has not taken stays on the bus unchanged, across swaps | `a_request_held` | unbounded | PASS |
| settle | `tol_iterctl` | NCP 2 | with the engine quiet, an iteration begins or done comes within 24 cycles | `a_settle` | bounded, depth 40 | PASS |
| settle_osd | `tol_iterctl` | NCP 2, OSD set | as settle, with post-processing | `a_settle` | bounded, depth 40 | PASS |
| tail | `tol_iterctl` | NCP 2 | from the third cycle of a run, the tail input of the budget check equals TAIL + 2 ceil(N/64) (R - C), saturated to 16 bits | `a_tail` | unbounded, k-induction depth 4 | PASS |
| cover | `tol_iterctl` | NCP 2 | a window budget-limited with OSD set (step 10) and a window that ran post-processing (step 16) | | cover, depth 40 | PASS |
| valid | `tol_iterctl_budget` | design widths | `o_valid` exactly after five cycles of steady inputs, with the sampled inputs equal to the current ones | | unbounded, k-induction depth 6 | PASS |
| iter_flag | `tol_iterctl_budget` | design widths | `o_iter_ok` equals now + I + P <= limit | `a_iter_flag` | unbounded, k-induction depth 6 | PASS |
| restart_flag | `tol_iterctl_budget` | design widths | `o_restart_ok` equals now + 2 I + 2 P + SETTLE <= limit | `a_restart_flag` | unbounded, k-induction depth 6 | PASS |
| iter_fits | `tol_iterctl_budget` | design widths | an allowed iteration writes last by the deadline less the tail input | `a_iter_fits` | unbounded, k-induction depth 6 | PASS |
| restart_fits | `tol_iterctl_budget` | design widths | an allowed restart ends its drain and next iteration by the deadline less the tail input | `a_restart_fits` | unbounded, k-induction depth 6 | PASS |
| osd_flag | `tol_iterctl_budget` | design widths | `o_osd_ok` equals now + L_osd <= limit | `a_osd_flag` | unbounded, k-induction depth 6 | PASS |
| osd_fits | `tol_iterctl_budget` | design widths | an allowed post-processing run ends by D - TAIL | `a_osd_fits` | unbounded, k-induction depth 6 | PASS |
| write_phase | `tol_iterctl_measure` | NCP 2, design widths | the write phase covers the span from the acceptance of every iteration's last slot to its last write | | unbounded, k-induction depth 12 | PASS |
| cover | `tol_iterctl_budget` | design widths | an iteration allowed without a restart, an iteration refused and a restart allowed with a backlog (each at step 5) | | cover, depth 10 | PASS |
| rounds | `tol_ingest` | small | rounds in consecutive slots, later beats in the round's slot, CLOSE only for an open round, no round into a full ring | | bounded, depth 14 | PASS |
| noise | `tol_ingest` | small | every later beat of a round reads the noise copy the round opened with | | bounded, depth 16 | PASS |
| solve | `tol_osd_elim` | v4c6, v5c8 | when the system is reported consistent, the flips read from `o_flip` satisfy every loaded row, and done comes within 2 VARS + 2 cycles of the start | | unbounded, k-induction depth 24 and 29 | PASS |
| unsolvable | `tol_osd_elim` | v4c6 | a system reported inconsistent has no solution in the columns below the count | | unbounded, k-induction depth 24 | PASS |
| cover | `tol_osd_elim` | v5c8 | a corrected system below VARS columns (step 19), an inconsistent system (21), a corrected system with two or more flips (27) and one with column 0 skipped (27) | | cover, depth 29 | PASS |

The bounded depths cover the behaviour as follows. At the small size a
window of `tol_window` runs from its start to its release in about 5 cycles,
so depth 20 holds two whole windows and the final window of a drain, and
depth 36 three to four. The tag task stops at depth 16, one whole window and
the drain after it, because each further cycle of the ring's tag array costs
more than the CI budget allows, so the tags of later windows are checked in
simulation only. A record of `tol_commit` takes 14 cycles from reset,
so depth 24 holds one whole record and the first beat of the next. In
`tol_iterctl` a quiet spell longer than 24 cycles would show within depth 40
from a window started in the first cycles.

The following table gives the tasks added for the windows, records, swap and
budget as `make formal` reported them, with the time of each task on a
shared machine with two tasks in parallel.

| Task | Result | Kind | Depth | Time |
|---|---|---|---|---|
| window.order | PASS | bounded, abc bmc3 | 36 | 29 s |
| window.range | PASS | bounded, abc bmc3 | 20 | 72 s |
| window.tag | PASS | bounded, abc bmc3 | 16 | 47 s |
| window.swap | PASS | unbounded, abc pdr | | 5 s |
| window.cover | PASS | cover, smtbmc | 22 | 23 s |
| commit.order | PASS | bounded, abc bmc3 | 24 | 31 s |
| commit.record | PASS | unbounded, abc pdr | | 7 s |
| commit.cover | PASS | cover, smtbmc | 30 | 3 s |
| csr.swap | PASS | unbounded, abc pdr | | 11 s |
| csr.cover | PASS | cover, smtbmc | 20 | 9 s |
| csr.bus_hold | PASS | unbounded, abc pdr | | 23 s |
| iterctl.settle | PASS | bounded, abc bmc3 | 40 | 44 s |
| ingest.rounds | PASS | bounded, abc bmc3 | 14 | 97 s |
| ingest.noise | PASS | bounded, abc bmc3 | 16 | 147 s |
| budget.valid | PASS | k-induction, yices | 6 | 2 s |
| budget.iter_flag | PASS | k-induction, yices | 6 | 3 s |
| budget.restart_flag | PASS | k-induction, yices | 6 | 5 s |
| budget.iter_fits | PASS | k-induction, bitwuzla | 6 | 75 s |
| budget.restart_fits | PASS | k-induction, bitwuzla | 6 | 105 s |
| budget.cover | PASS | cover, smtbmc | 10 | 1 s |

The tasks of `tol_iterctl` and `tol_iterctl_budget` with post-processing
were run one by one with `sby`, three at a time, on a machine with a load
average near 40, with the following results. The five faults of these two
units in section 9 each ended in FAIL on the listed assertion in that run.

| Task | Result | Kind | Depth | Time |
|---|---|---|---|---|
| iterctl.settle | PASS | bounded, abc bmc3 | 40 | 468 s |
| iterctl.settle_osd | PASS | bounded, abc bmc3 | 40 | 665 s |
| iterctl.cover | PASS | cover, smtbmc | 40 | 89 s |
| budget.valid | PASS | k-induction, yices | 6 | 8 s |
| budget.iter_flag | PASS | k-induction, yices | 6 | 17 s |
| budget.restart_flag | PASS | k-induction, yices | 6 | 35 s |
| budget.osd_flag | PASS | k-induction, yices | 6 | 12 s |
| budget.iter_fits | PASS | k-induction, bitwuzla | 6 | 509 s |
| budget.restart_fits | PASS | k-induction, bitwuzla | 6 | 363 s |
| budget.osd_fits | PASS | k-induction, bitwuzla | 6 | 164 s |
| budget.cover | PASS | cover, smtbmc | 10 | 3 s |

The task `budget.write_phase` was added later and ran in `FORMAL_JOBS=1
FORMAL_UNITS=budget bash formal/run.sh` on a machine with a load average
near 20, where it passed by k-induction with yices at depth 12 in 184 s, and
its fault `budget_write_phase` ended in FAIL within 1 s. Every other task and
fault of the unit ended as expected in the same run (13 of 13).

The reference of the budget harness writes L_osd and the restart drain in
the widths and the form of the design (19-bit sums, the drain as a choice
between two sums). With L_osd in 32 bits and the drain plus a separate
reserve, yices left `restart_flag` undecided after ten minutes.

Before the two `tol_ingest` tasks were added, `make formal` ran all 44 proof
tasks to PASS and all 22 faults of section 9 to FAIL in 5 min 27 s with two
parallel tasks (`FORMAL_JOBS=2`), and in 7 min 4 s with one. The two
`tol_ingest` tasks were then timed in a run with one task at a time on a
machine with a load average near 20, in which every task took two to four
times its usual time. That run (`FORMAL_JOBS=1 make formal`) ended with all
68 tasks as expected in 19 min 40 s of wall time and 7 min 12 s of CPU time,
With the resynchronization fix of section 8, `FORMAL_JOBS=3 make formal`
ended with all 69 tasks as expected (46 proof and cover tasks and 23 faults)
in about 4 minutes of wall time, with other runs on the machine. The times in the
table above for the `tol_ingest` tasks are from that run. With the budget proof,
`FORMAL_JOBS=2 make formal` ended with all 77 tasks as expected (52 proof and
cover tasks and 25 faults) in 9 min 30 s of wall time on a shared machine,
and the times of the `budget` tasks above are from that run.
With the elimination proofs of section 6, `FORMAL_JOBS=2 make formal` ended
with all 91 tasks as expected (60 proof and cover tasks and 31 faults) in
22 min 24 s of wall time and 18 min 16 s of processor time, on a machine
with a load average near 30.

The first run with the assertion check of section 9 (`FORMAL_JOBS=2 make
formal`, load average near 20) ended with 90 of 91 tasks as expected in
41 minutes. Every proof passed, and the one bad task was `win_swap`, which
failed on `a_no_start` where the table then named only `a_grant_idle`. Two
further runs of every fault, each applied and run with `sby` as `run.sh`
does, showed that `arb_log` fails on different instances of
`g_log[*].a_log_subset` from run to run. The table now accepts both
assertions of `win_swap` and every instance for `arb_log`, and
`FORMAL_UNITS="rr_arbiter msgmem_arb window" make formal` then ended with
all 36 of its tasks as expected. A run of `rr_arbiter` and `msgmem_arb` with
the earlier table failed `rr_wait_bound`, `arb_exactly_once`,
`arb_wait_bound` and `arb_log`, each on the assertions the table left out.

The tasks of `formal/msgmem_msg/` ran in `FORMAL_UNITS=msgmem_msg bash
formal/run.sh` with two tasks in parallel on a shared machine with a load
average near 8, with the following results. Both of its faults in section 9
ended in FAIL on `a_latest` within 3 s, and the run ended with 4 of 4 tasks
as expected in 172 s of wall time.

| Task | Result | Kind | Depth | Time |
|---|---|---|---|---|
| msgmem_msg.latest_w4 | PASS | unbounded, abc pdr | | 105 s |
| msgmem_msg.latest_w8 | PASS | bounded, abc bmc3 | 16 | 168 s |

## 8 Known failures and gaps

`tol_ingest` is checked against the guarantee of the first cut with bounded
proofs (`ingest.rounds` at depth 14, `ingest.noise` at depth 16, abc bmc3).
Both found a fault of the design, first in the single-stage `tol_ingest` and
again in the pipelined one, which is now fixed (below), and both pass. No
task is listed in `formal/known_failures.tsv` at present.

The queue (32 x 337 bits) is above the wrapper's 4,096-bit limit, so
`tol_ram_1r1w` takes eight `fakeregfile_32x46` macros, whose rtl model is
empty under `SYNTHESIS`. The harness reads `formal/ingest/fakeregfile_32x46.sv`
in its place, a model with the same ports and the registered read of the
macro, and reads no `rtl/fakeregfile_*.sv`. Its output holds after a cycle
without a read, which the wrapper never uses. A beat leaves as an item six
cycles after it enters the port. The counterexamples below end at step 13,
so depth 14 holds them. Depth 15 of `ingest.rounds` did not finish within the
task limit of 240 s that applied then, so the task stops at 14.

The `ingest.rounds` counterexample had no swap, a drain request at step 2
whose DRAIN item leaves at step 6 ahead of every round, and GAP 1, CONFIRM 1,
BURST 1, INTERVAL 7, IDLE 4097, N 6, M_X 4 and M_Z 0 held steady (steps of
the trace, one beat each).

| Step | Beat (tag, type, index) | Outcome before the fix |
|---|---|---|
| 1, 2 | 0x7C00 Z 0, 0x7C00 X 8 | round 0 (0x7C00) opens in slot 0, its beat leaves at step 7 |
| 3, 4 | 0x7BFE X 8, 0x7BFE X 8 | d = -2 beyond GAP, candidate |
| 5, 6 | 0x7BFF Z 0, 0x7BFF X 8 | rule 3, candidate |
| 7, 8 | 0x7C00 Z 0, 0x7C00 Z 0 | rule 3, resynchronization to the tag of the open round |
| 13 | item: BEAT, slot 3, tag 0x7C00, Z 0 | no CLOSE and no ERASED item before it: `a_beat_slot` (open round in slot 0) |

Rule 3 of section 4.3 used to send a beat with the candidate's tag plus 1 to
rule 8 whatever d was, so the resynchronization reopened the tag of the open
round, and `tol_window_rounds`, which recognizes an opening beat only by a tag
change, took the new round's beats as beats of round 0. The `ingest.noise`
counterexample was the same stream with CONFIRM 2 and a noise swap at step 6.
Rule 3 now excludes d = 0, so a beat on the current tag always goes to rule 4
and the stream above keeps one round 0x7C00. The fault `ingest_same_tag` of
section 9 puts the old rule back and `ingest.rounds` catches it, and
`test_frontend_unit::test_ingest_candidate_into_open_round` runs the same
stream in simulation against the model.

The noise swap completion
(the swap is done only when the last round of the old copy has closed) has
no proof either, and the window proof assumes the first cut rather than
using a passing proof of it.

## 9 Deliberate faults

Each fault below is a deliberate test bug. `run.sh` applies it as a
one-line change to a copy of the RTL in the build folder and runs one task,
which must find a counterexample. The faults are never part of the RTL. The
last column gives the assertions accepted for the fault, and `run.sh` reads
it. Every assertion that the counterexample fails must be one of them, so a
fault caught by another assertion fails `make formal` until the table is
corrected. An index written `[*]` accepts every instance of a generate loop,
because each instance states the same property for another requester or
bank and the counterexample decides which of them fails. Two faults are
accepted on two assertions. A lane cleared by its neighbour's grant is never
granted (`a_all`) while the neighbour stays to be granted again (`a_once`),
and the counterexample of `arb_exactly_once` fails both at the same step. A
grant raised while a window runs fails `a_grant_idle` in its own cycle and
`a_no_start` in the next, and `abc pdr` has returned either counterexample
in repeated runs of `win_swap` on the same files. The wait-bound fault of
`tol_msgmem_arb` is caught by a strengthening assertion of the same task
before `a_slot_length`, because the first subset already leaves a loaded
bank idle. The write-phase fault of `tol_iterctl_measure` is caught by the
strengthening assertion on the stored acceptance cycle. In one run with
`sby` on a copy without the strengthening of the cycles and the running
maximum, its base case failed `a_write_phase` itself at step 9.
The tail fault of `tol_iterctl` is caught by the task `iterctl.tail`.
`a_settle` only bounds how long a quiet controller waits, and a tail that is
too small only admits more iterations, so it cannot fail there. The RTL's own
`a_iter_fits` reads the design's tail register and misses it in simulation
too. `a_tail` checks that the tail input of the budget check equals TAIL + 2
ceil(N/64) (R - C), worked out in the harness, from the third cycle of a run
on (k-induction with yices at depth 4), and the budget proof holds for every
tail it is given.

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
| rr_wait_bound | rr_arbiter.wait_bound_n4 | priority pointer never moves | `g_wait[*].a_wait_bound` |
| arb_bank_exclusive | msgmem_arb.bank_exclusive_l4 | a lane requests every bank from its own upward | `a_bank_enable` |
| arb_exactly_once | msgmem_arb.exactly_once_l4 | a grant clears the neighbouring lane | `a_once`, `a_all` |
| arb_wait_bound | msgmem_arb.wait_bound_l4 | one bank served per subset | `g_bank_busy[*].a_bank_busy` (strengthening) |
| arb_held | msgmem_arb.held_l4 | held operation overwritten while busy | `a_held` |
| arb_log | msgmem_arb.log_l4 | every lane logged with the last subset | `g_log[*].a_log_subset` |
| win_order | window.order | a window advances the base by its length in place of C | `a_first` |
| win_range | window.range | the final window commits one round fewer than it holds | `a_final` |
| win_tag | window.tag | the header tag is read at the next window's first slot | `a_tag` |
| win_swap | window.swap | the grant is raised while a window runs | `a_grant_idle`, `a_no_start` |
| csr_swap | csr.swap | a pending swap is checked without the grant | `a_done_granted` |
| csr_bus_hold | csr.bus_hold | a waiting read takes its copy from the active copy of each cycle | `a_request_held` |
| commit_order | commit.order | beat 0 carries the window length in place of C | `a_beat0` |
| commit_record | commit.record | the last beat flag is set on the X logical frame beat | `a_last` |
| iterctl_settle | iterctl.settle | the drain after a run waits for a restart | `a_settle` |
| ingest_same_tag | ingest.rounds | rule 3 pairs a beat on the candidate's next tag even at d = 0 | `a_beat_slot` |
| budget_nearest | budget.iter_fits | the later of D - TAIL and Q - TAIL is taken as the nearest limit | `a_iter_fits` |
| budget_restart_run | budget.restart_fits | a restart's room leaves out the first iteration of the new run | `a_restart_fits` |
| budget_osd_write | budget.osd_fits | L_osd leaves out the write phase | `a_osd_fits` |
| budget_write_phase | budget.write_phase | the write phase is measured from the issued flag, one cycle after the last slot | `a_issue_cycle0`, `a_issue_cycle1`, `a_write_phase` (strengthening first) |
| budget_iter_write | budget.iter_flag | an iteration's need leaves out the write phase | `a_iter_flag` |
| budget_restart_write | budget.restart_flag | the restart drain leaves out its second write phase | `a_restart_flag` |
| budget_osd_drain_write | budget.restart_flag | the restart drain with post-processing leaves out its third write phase | `a_restart_flag` |
| iterctl_osd_wait | iterctl.settle_osd | the post-processing decision waits for a restart | `a_settle` |
| iterctl_tail | iterctl.tail | the tail of a final window leaves out its extra rounds | `a_tail` |
| osd_rhs_xor | osd.solve_v4c6 | the right-hand side is not xored with the pivot row's | `a_flips_solve` |
| osd_pivot_reuse | osd.solve_v4c6 | a pivot row stays a candidate for later columns | `a_flips_solve` |
| osd_flip_rhs | osd.solve_v4c6 | every pivot column is flipped, whatever its right-hand side | `a_flips_solve` |
| osd_consistent | osd.unsolvable_v4c6 | consistency is checked on the pivot rows in place of the others | `a_inconsistent_unsolvable` |
| msg_drop_pair | msgmem_msg.latest_w4 | a slot-0 write drops the last buffered word, also from a complete pair or a lone last word | `a_latest` |
| msg_forward | msgmem_msg.latest_w4 | a fetch takes its pair from the RAM while a word of it waits in the write buffer | `a_latest` |
