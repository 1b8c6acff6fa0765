==================================
Toliman-BP verification plan
==================================

1 Approach
==========

The block has one transaction-level reference model in Python
(``dv/model/tolmodel``), written from the interface specification without
reference to the RTL. It has a bit-exact part and a float64 part, and the
package also holds the table compiler, the table image writer with its CRC,
the galois checks and the stimulus generator. Expected values come only from
the model, SciPy and galois. Where the model and the RTL disagree, the
specification decides which one is fixed.

Tests are pytest files in ``dv/tests`` that build Verilator testbenches from
``dv/tb`` with assertions on, run them from a random initial state on fixed
seeds, and compare. ``make test`` runs them all and fails on any mismatch,
assertion or cycle watchdog. Unit testbenches exist for the hardest units
only: ``tol_gkp_llr`` (accuracy sweep), ``tol_cnp`` and ``tol_msgmem``. The
engine has its own testbench because it is the largest unit. Everything else
is tested at the top level.

Two Murphi models (``make model``, outside CI) check the round-tag rules and
the posterior read-to-write pipeline before the RTL of ``tol_ingest`` and
``tol_msgmem``.

2 Tests
=======

The following table lists the tests, what they check and the make target
that runs them.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Checks
     - Target
   * - ``test_tables``
     - gross code, H_X H_Z^T = 0, masks, groups, bank-conflict-free slots,
       layer distance, iteration length, CRC, stimulus statistics
     - ``make test``
   * - ``test_model``
     - model against SciPy, hand cases and galois, front-end fault cases,
       convergence and credit rules
     - ``make test``
   * - ``test_gkp_llr``
     - all 65,536 codes at 32 sigma points against SciPy within 0.25,
       bit-exact LLR, wrap boundary, clamping, copies, strobes
     - ``make test``
   * - ``test_noise_read``
     - host reads of the noise copy in use with beats at one per cycle of
       both types and of one type only: wait at most 216 cycles, items late
       by at most two cycles, the wait with two beats held, read data and
       LLRs
     - ``make test``
   * - ``test_cnp``
     - check processors against the model in both check rules
     - ``make test``
   * - ``test_msgmem``
     - conflict in every slot, odd and even holds, odd slot counts, replay,
       message memory port use, wait bound
     - ``make test``
   * - ``test_engine``
     - engine windows against the model, both schedules, several sigmas,
       conflict-forcing table, permuted check order, cycle counts, a flush
       of one and of many cycles in the load, the read phase and the write
       phase, in flooding, around a restart and with odd slot counts, then
       further windows against the model
     - ``make test``
   * - ``test_frontend_unit``
     - ingest tag rules, flush, clip and leak, full-rate tag skips; window
       loads, words, readout and queue limits, a flush while windows are
       queued, during a load, a readout and a drain
     - ``make test``
   * - ``test_csr_unit``
     - register map, access types, counters, interrupt, AXI4 table port
       responses, CRC, swap refusals
     - ``make test``
   * - ``test_top``
     - end-to-end records against the model with backpressure, faults,
       swaps, drain, flush and reset in mid-traffic, latency on every window,
       ring overflow, a beat and a register or table access in the first
       cycle after each reset, the drain split checked against section 5.3
     - ``make test``
   * - ``test_top_modes``
     - sum-product in both schedules, restarts with decimation, two
       equal-weight degenerate errors over seeds, flush and reset, the
       governor under a fast round rate and with a queued window, and a
       worst-case latency run, each against the model, the latency bound and
       GF(2)
     - ``make test``
   * - proofs
     - FIFO order, no loss and no duplicate; arbiter grants, exclusive banks,
       every lane served once per slot, bounded waits; round order through
       the windows and records, the swap point, the iteration controller's
       settling (section 6)
     - ``make formal``
   * - coverage
     - lines and branches of ``rtl/`` and the cover points of
       ``dv/coverage/cover_points.tsv`` over the whole suite
     - ``make coverage``
   * - decoding quality
     - 500 windows of the engine RTL against the model, then the bit-exact
       and float64 failure rates over 20,000 windows
     - ``make quality``
   * - throughput soak
     - 2,000 rounds at one round per 768 cycles at sigma 0.30 through
       ``tol_top``, no input overflow and every window within the latency
       bound (``test_top``, ``TOL_LONG=1``)
     - ``make soak``
   * - round-tag model
     - contiguous rounds, one round per corrupted tag, resync, no deadlock
     - ``make model``
   * - posterior model
     - no read misses an earlier write, no overlapping write phases, no
       deadlock, message memory port use
     - ``make model``

3 Cover points
==============

The following table lists the cover points. Each is reached by the test
named beside it.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Test
   * - sample on the wrap boundary (codes +4096 and -4096)
     - ``test_gkp_llr``
   * - LLR saturated at both signs
     - ``test_gkp_llr``
   * - noise entry clamped low and high
     - ``test_gkp_llr``, ``test_top``
   * - round with every sample clipped, absent round
     - ``test_model``, ``test_top``
   * - repeated round tag, late round, out-of-order rounds
     - ``test_model``, ``test_top``
   * - single corrupted tag bit, within and beyond the gap limit
     - ``test_model``, ``test_top``
   * - counter restart and forward jump followed after CONFIRM rounds
     - ``test_model``, ``test_top``
   * - tag advancing on every beat, token bucket empty
     - ``test_model``, ``test_top``
   * - partial round closed by tlast and by idle timeout
     - ``test_model``, ``test_top``
   * - duplicated beat, malformed type and index
     - ``test_model``, ``test_top``
   * - ring full, round overflowed and entered later
     - ``test_top``
   * - slot split into conflict subsets, lane waiting the longest
     - ``test_msgmem``, ``test_engine``
   * - iteration with an odd slot count
     - ``test_msgmem``
   * - layer held by the dependency check
     - ``test_engine``
   * - layered convergence blocked by a sign change
     - ``test_model``, ``test_engine``
   * - flooding convergence with the next iteration's writes dropped
     - ``test_engine``
   * - best state older than the last state (best-decision bit read out)
     - ``test_engine``
   * - oscillation, restart with decimation, restart count reached
     - ``test_model``, ``test_engine``
   * - two equal-weight degenerate errors resolved deterministically
     - ``test_top_modes``
   * - window stopped by the budget, zero-iteration window
     - ``test_top``
   * - window whose budget is limited by a queued window's deadline
     - ``test_top_modes``
   * - table swap requested mid-window, shadow write during a pending swap
     - ``test_top``
   * - swap refused for CRC, geometry and size change without flush
     - ``test_csr_unit``, ``test_top``
   * - drain at W 12, C 1 with backlog, late drain
     - ``test_model``, ``test_top``
   * - flush with beats during it and a size-changing swap
     - ``test_top``
   * - output backpressure over a whole record
     - ``test_top``
   * - reset in mid-traffic, access in the first cycle after reset
     - ``test_top``
   * - counter write and event in one cycle, W1C and event in one cycle
     - ``test_csr_unit``

4 Mutants
=========

``dv/mutants/mutants.tsv`` holds 30 one-line RTL faults. These are deliberate
test bugs, each applied by ``make mutants`` to its own copy of ``rtl/`` and run
against the test named in its row, never switched into the product. The lines
are drawn with ``shuf`` from a fixed random source by ``dv/mutants/draw.py``,
half from control logic and half from datapath logic, in proportion to each
unit's lines, and each line gets the first operator of a fixed list that
applies. A unit's rows are drawn when its RTL first lands with passing tests,
and later draws only add rows. A row leaves the table only when its file does
not elaborate or its line is gone. A mutant that survives needs a new test or
an equivalence proof, and at most two are waived, each with its reason in
``dv/mutants/waivers.tsv``. ``dv/mutants/ci_units.txt`` lists the units whose
rows run in CI.

5 Protocol models
=================

``make model`` runs both Murphi models with rumur. Besides the models as
specified, it runs each earlier draft rule once and requires the
counterexample that rule produced, so the models are shown to fail where they
should. Every run is cut at five minutes and fails when it is cut.

The round-tag model uses 3-bit tags, two beats per round, three ring slots,
W 2 and C 1, a bucket of two tokens refilled every second cycle, an idle
timeout of three and a candidate count that saturates at 3 (15 in the
design). It leaves out slot indices, the item FIFO delay, counters, malformed
beats and noise swaps. Its ghost checks of true rounds cover runs with at
most one fault. It found four faults in the first draft of the rules: a first
beat with a wrong tag shifting every later round, a corrupted last beat
entering the next round, a resynchronization without erased rounds, and a
restart landing in the late window. Each is now a rule of section 4.3 and a
directed test in ``test_model`` and ``test_frontend_unit``.

A clean run never sees a refused resynchronization, because a stream followed
at its own rate refills the bucket during the candidate rounds. Two settings
reach one anyway. A refill every third cycle lets arbitrary beats drain the
bucket, and SHORT_BUCKET lets a clean run empty it once during the candidate
rounds of a restart, as other traffic would. With the second setting the
earlier rule, which inserted CONFIRM - 1 erased rounds whatever the count,
puts a round's samples into the next round number. The following table gives
the round-tag runs of ``make model`` and what each leaves out besides the
above.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - Run
     - Setting
     - Leaves out
   * - ``round_tag``
     - as above
     - nothing more
   * - ``round_tag_draft_*``
     - one earlier draft rule each, counterexample required
     - liveness after the counterexample
   * - ``round_tag_rate_limited``
     - refill every third cycle
     - nothing more
   * - ``round_tag_rate_limit_cover``
     - refill every third cycle, stops at the first refused resynchronization
     - everything after that state
   * - ``round_tag_refused``
     - SHORT_BUCKET
     - nothing more
   * - ``round_tag_draft_refused``
     - SHORT_BUCKET with CONFIRM - 1 erased rounds, counterexample required
     - liveness after the counterexample

The posterior model uses one check processor, two lanes, six layers of two or
three slots, latencies of one to four cycles and at most two subsets per slot.
It leaves out data values, the flooding schedule, epochs, window starts and
restarts. It found that the idle cycle of an odd iteration must come before
the iteration's last slot, and that a pair must be writable in the cycle its
last word arrives. Its runs with ``CONFLICT=false`` put the two rows of a
group on different banks, so the pipeline runs at full rate, and the last
three runs put back one earlier rule each and require its counterexample.

The following table gives every run of ``make model`` with two threads
(``MODEL_THREADS=2``, a run that expects a counterexample uses one). The
whole target took about 11 minutes on a shared machine, most of it compiling
the generated verifiers. The round-tag rows are from a second run of those
runs alone, after the rate-limited run took back its liveness checks.

.. list-table::
   :header-rows: 1
   :widths: 36 16 10 38

   * - Run
     - States
     - Time
     - Result
   * - ``round_tag``
     - 154,505
     - 29 s
     - no error
   * - ``round_tag_draft_first``
     - 22,556
     - 1 s
     - good round lost
   * - ``round_tag_draft_pair``
     - 29,286
     - 2 s
     - round holds samples of another
   * - ``round_tag_draft_resync``
     - 111,361
     - 12 s
     - round holds samples of another
   * - ``round_tag_draft_late``
     - 127,843
     - 14 s
     - dropped without an erased round
   * - ``round_tag_rate_limited``
     - 480,104
     - 58 s
     - no error
   * - ``round_tag_rate_limit_cover``
     - 8,665
     - 0 s
     - rate-limited resynchronization reached
   * - ``round_tag_refused``
     - 166,181
     - 17 s
     - no error
   * - ``round_tag_draft_refused``
     - 165,064
     - 19 s
     - round holds samples of another
   * - ``posterior_pipe``
     - 3,803,404
     - 85 s
     - no error
   * - ``posterior_pipe_full_rate``
     - 3,559,340
     - 83 s
     - no error
   * - ``posterior_pipe_pad_active``
     - 3,528,724
     - 86 s
     - no error
   * - ``posterior_pipe_same_cycle``
     - 3,939,540
     - 91 s
     - no error
   * - ``posterior_pipe_no_idle``
     - 350,238
     - 7 s
     - message write buffer overflow
   * - ``posterior_pipe_idle_after``
     - 353,118
     - 7 s
     - message write buffer overflow
   * - ``posterior_pipe_no_through``
     - 53,344
     - 1 s
     - message write buffer overflow

6 Formal proofs
===============

``make formal`` runs the SymbiYosys proofs of ``formal/`` at the small size
(an 8-qubit code, W up to 3, two lanes) and one deliberate fault per
property, which must be caught. ``formal/README.md`` gives every task with
its result, kind, depth and time, the assumptions of every harness and the
faults. Each property is also written as concurrent SVA at the end of its
RTL module and runs in every testbench that contains the module.

Round order is proved per unit boundary, each proof assuming at its input
what the one before guarantees at its output. The following table gives the
pieces.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Unit
     - Proved
     - Proof
   * - ``tol_window``
     - from a contiguous round stream, windows whose committed ranges are
       contiguous, do not overlap and cover every round up to a drain point
       exactly once, headers in order with the right first-round tag, W and
       C, windows started only on closed rounds
     - bounded, depth 20 and 36
   * - ``tol_commit``
     - one record per header in header order, beat 0 with the header's
       window, tag, C and length, the last beat where the geometry puts it
     - bounded, depth 24, and unbounded
   * - ``tol_csr``, ``tol_window``
     - the active copy and the latched registers change only at a swap done,
       and no window runs or starts while the swap grant is up
     - unbounded
   * - ``tol_iterctl``
     - with a quiet engine, an iteration begins or done comes within 24
       cycles
     - bounded, depth 40
   * - ``tol_iterctl_budget``
     - the iteration and restart flags follow the formulas of section 6.6
       of the interface specification once the inputs are steady, and an
       allowed iteration, or a restart with its drain and next iteration,
       ends by the deadline less TAIL
     - unbounded, k-induction depth 6
   * - ``tol_ingest``
     - rounds in consecutive ring slots, later beats of a round in its slot
       and on its noise copy, no round into a full ring
     - bounded, depth 14 and 16

The ``tol_ingest`` proofs found a fault that is now fixed. A resynchronization
whose target was the tag of the open round, which rules 3 and 8 of section 4.3
of the interface specification allowed, opened a new round with the same tag
and no CLOSE item, and ``tol_window`` took its beats as beats of the open
round. Rule 3 now excludes the current tag, and the deliberate fault
``ingest_same_tag`` puts the old rule back for the proof to catch. The proofs
read the pipelined ``tol_ingest`` (``tol_ingest_ring``, item queue in
``tol_ram_1r1w``) with a formal model of the register-file macro in place of
the rtl model, which is empty under ``SYNTHESIS``. The window proof assumes
the guarantee of ``tol_ingest`` rather than using the ingest proof.

The budget proof keeps the design widths and assumes only that the deadline
and queue limit less TAIL lie within 2^28 cycles of the current cycle.
Together with the ``tol_iterctl`` proof it gives that the controller begins an
iteration only when that iteration ends by the deadline less TAIL, and begins
another iteration or ends the window within 24 cycles once the engine is
quiet. The noise swap completion has no
proof, and is covered by the tests and the assertions of ``tol_ingest``.


7 Coverage
==========

Coverage is collected from the suite run itself. ``make test
TOL_COVERAGE=1`` builds every testbench with Verilator line and user
coverage and the cover points of ``dv/coverage/tol_cover.sv`` bound in, and
``make coverage TOL_COVERAGE=1`` merges the data of that run and reports it.
``make coverage`` alone runs the suite that way first. The figures count
only points in files of ``rtl/``, summed over every instance, parameter set
and testbench. ``dv/coverage/README.md`` defines how lines and branches are
counted.

Lines and branches must each reach 90 %, and every cover point of section 3
must be hit. The report also fails when the data does not come from one
whole, passing run of ``dv/tests`` on the current RTL, when a run left no
data file, when a line of the data does not parse, or when an exclusion has
no reason or matches no point.

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with its reason.
The following table lists them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - every point inside an ```ifndef SYNTHESIS`` block
     - assertion-only code: the properties and their helper logic at the end
       of each module are checked by the assertions, not run as design code

No complete coverage run of the whole suite has been recorded yet, so no
figure is given here and coverage is not part of CI. A run of the seven test
files that build neither ``tb_engine`` nor ``tb_top`` gave 96.9 % of lines and
93.7 % of branches of the files they cover, and hit 31 of the 54 cover
points. ``dv/coverage/README.md`` lists the partial figures.

8 Continuous integration
========================

``.ci/run`` installs the Python packages and then runs the test command
``make lint elab formal test mutants``, one target at a time, and fails on the
first target that fails. On a machine of eight cores or more it sets
``TOL_BUILD_JOBS`` to 4 and ``TOL_HEAVY_BUILDS`` to 2.

``dv/tests/vsim.py`` keeps every Verilator build in ``build/testbenches``
under a digest of its options, the Verilator version and the text of its
sources. A test file, a pytest worker or a mutant that asks for the same
testbench reuses that build, and concurrent requests wait for the first one.
Builds of ``tb_top`` and ``tb_engine`` need about a gigabyte each, so at most
``TOL_HEAVY_BUILDS`` of them (default 1) run at once. ``make mutants``
elaborates every mutant's copy of ``rtl/`` first and then runs the mutants'
tests ``JOBS`` at a time, longest first. A mutant shares every testbench
whose sources it leaves unchanged.

The parallel jobs are set by make variables, as the following table shows.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Variable
     - Default
     - Use
   * - ``JOBS``
     - 4
     - pytest workers of the suite, mutants run at once
   * - ``TOL_SIM_JOBS``
     - ``JOBS``
     - top-level simulations run at once by ``test_top``
   * - ``TOL_BUILD_JOBS``
     - 2
     - compile jobs of one Verilator build
   * - ``TOL_HEAVY_BUILDS``
     - 1
     - builds of ``tb_top`` or ``tb_engine`` at once
   * - ``QUALITY_JOBS``
     - 2
     - worker processes of ``make quality``

The following table gives the time of each target of ``.ci/run`` on a clean
clone on the eight-core machine. ``make mutants`` had not finished there, and
its time is from a run of three at a time alongside other work.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Target
     - Time
     - Conditions
   * - ``lint``
     - 94 s
     - two Verilator and two slang runs
   * - ``elab``
     - 8 s
     - Yosys with slang
   * - ``formal``
     - 333 s
     - ``FORMAL_JOBS=2``
   * - ``test``
     - 1,033 s
     - ``JOBS=4``, ``TOL_BUILD_JOBS=4``, ``TOL_HEAVY_BUILDS=2``
   * - ``mutants``
     - 3,507 s
     - three at a time, ``TOL_BUILD_JOBS=2``, ``TOL_HEAVY_BUILDS=1``, not in
       ``.ci/run``

The following targets run outside CI because of their length: ``make
quality`` (section 2), ``make soak``, which runs the 2,000-round throughput
test of ``test_top`` with ``TOL_LONG=1``, ``make model`` and ``make synth``.


9 Layout and gate level
=======================

9.1 Layout
----------

``make pnr`` runs ``tol_top`` through the OpenROAD flow on ASAP7 in
``build/pnr``, from ``syn/pnr/config.mk`` and the constraints of
``syn/tol_top.sdc`` (2,604 ps, separate minimum and maximum delays on every
port, no timing exceptions). The flow synthesizes with the slang frontend and
the ABC area script, and times every step at the WC and BC corners. The
full-size block is too large to route on the project machine, so it is laid
out at the reduced size of the following table. That size still holds the
gross code at W = 6, with 18 groups of four rows per type.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20

   * - Parameter
     - Layout
     - Full size
   * - ``N_MAX``
     - 144
     - 1152
   * - ``M_MAX``
     - 72
     - 576
   * - ``W_MAX``
     - 6
     - 12
   * - ``G_MAX``
     - 18
     - 36
   * - ``K_MAX``
     - 12
     - 64
   * - ``NCP``
     - 4
     - 32
   * - ``MSG_WORDS``
     - 432
     - 1152

Two hooks of the flow feed the check. ``syn/pnr/arrays.tcl`` prints the shape
of every elaborated array into the synthesis log, and ``syn/pnr/corners.tcl``
writes the worst setup and hold slack of each corner, the clock period and the
number of unrouted signal nets after the final report. ``syn/pnr/check.py``
then fails the run on any of the following:

1. a missing report or report section, or a line of the corner or DRC report
   that it cannot parse,
2. array depths in the synthesis log that do not follow from the parameters,
3. arrays shrunk to one row by the flow's memory mock,
4. a clock period other than the one in the SDC,
5. an unrouted signal net or a violation left by the detailed router,
6. negative setup or hold slack at WC or BC.

The flow refuses an array above 4,096 bits. At the layout size 33 arrays are
larger (the window ring banks, the message memory, the update logs, the check
processor results, the message banks, the row tables and the ingest item
queue), and even the smallest legal size keeps two update logs and the item
queue above the limit. Until those arrays map to the platform's macros, the
flow runs only with ``TOL_MOCK_MEMORIES=1``, which shrinks each of them to one
row, and the check fails such a run because it is not a layout of the whole
design.

9.2 Gate level
--------------

``make gate`` synthesizes the layout configuration with the flow and simulates
its netlist (``1_2_yosys.v``) in Icarus with the ASAP7 RVT cell models and
``empty.v``, every flop starting at X. The testbench ``dv/tb/tb_gate.sv``
reads the host scripts and writes the port log of ``tb_top``, so
``dv/tb/gate_run.py`` runs the registers-after-reset plan of ``test_top`` on
the netlist and replays the log on the model at the layout size. The plan
reads every register after reset, writes and reads back registers over
AXI4-Lite with strobes and error responses, raises and clears the interrupt
from beats dropped without a stream, and exercises the table port responses
and CRC. The testbench also requires every control output (stream ready and
valid, ``o_m_tlast``, the AXI4-Lite and AXI4 ready, valid, response and last
outputs, ``o_irq``) to be known in every cycle after reset, and no transfer
to be offered in reset. A table load with rounds and records is not run at
gate level, because a netlist with mocked memories does not hold the window
ring or the message memories.
