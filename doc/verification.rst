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
only: ``tol_gkp_llr`` (accuracy sweep), ``tol_cnp``, ``tol_msgmem`` and
``tol_osd``. The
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
   * - ``test_osd``
     - post-processing unit against the model's OSD core: consistent,
       inconsistent, rank-deficient and empty systems, clusters of exactly
       OSD_VARS variables and OSD_CHECKS checks and one past each, exactly
       OSD_VARS and OSD_CHECKS seeds and one past each (OSD_VARS + 1 in more
       sweep layers than the seed records hold), weight-8 columns, equal
       reliabilities, measurement variables, seeds in round 0 and in round R-1, random codes with
       posterior and write backpressure, flushes and resets in a run, a flush
       in each cycle from two before ``o_done`` to two after it; the same
       kinds of system on a second build at VARS 32 and CHECKS 64, compared
       with the model at those sizes, with every failure for size at the
       reduced limits; every corrected run solves its cluster and its
       committed checks over GF(2), no run with a ready port takes more
       than OSD_COST cycles after the sweep, and no run takes more than
       5 VARS + CHECKS + 46 cycles plus those in which its posterior port
       held a word back (``a_cost_bound``)
     - ``make test``
   * - ``test_msgmem``
     - conflict in every slot, odd and even holds, odd slot counts, replay,
       message memory port use, wait bound, slots right behind load beats
       that still wait in the port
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
   * - ``test_ingest_cover``
     - ingest streams for rare cover points: both wrap codes on every lane,
       a round with every sample clipped, a tag with one bit flipped beyond
       the gap limit, each against the ingest model
     - ``make test``
   * - ``test_csr_unit``
     - register map, access types, counters, interrupt, AXI4 table port
       responses, CRC, swap refusals, records of ``tol_commit``, mask words
       written with byte strobes beside reads and during the fold
     - ``make test``
   * - ``test_cover_csr``
     - records of codes without checks of one type or of both, a flush while
       a record's words are collected
     - ``make test``
   * - ``test_cover_engine``
     - engine windows with a cap of 0, with 510 iterations (the iteration
       count saturates at 255), flooding with a cap of 1 and restarts (the
       best state is the priors state of an earlier run), and group table writes with one byte
       strobe, each against the model
     - ``make test``
   * - ``test_cover_msgmem``
     - an iteration of exactly MSG_WORDS slots, against the scoreboard of
       ``test_msgmem``
     - ``make test``
   * - ``test_cover_top``
     - records under 98 % output backpressure, and a missing round in the
       last slot of the ring, against the model
     - ``make test``
   * - ``test_cover_osd``
     - windows due post-processing with L_osd longer than the latency bound,
       against the model: no iteration, no OSD bit, every unconverged type
       budget-limited
     - ``make test``
   * - ``test_top``
     - end-to-end records against the model with backpressure, faults,
       swaps, drain, flush and reset in mid-traffic, latency on every window,
       ring overflow, a beat and a register or table access in the first
       cycle after each reset, reads of the active graph tables with no
       window in decode, the drain split checked against the port figures of
       section 5.3, with drains at the edges of those figures and before a
       swap that changes W, and table writes right after a refused swap
     - ``make test``
   * - ``test_top_modes``
     - sum-product in both schedules, restarts with decimation, two
       equal-weight degenerate errors over seeds, flush and reset, the
       governor under a fast round rate and with a queued window, and a
       worst-case latency run, each against the model, the latency bound and
       GF(2)
     - ``make test``
   * - ``test_top_osd``
     - post-processing against the model in both schedules and with
       restarts, zero-iteration windows at the OSD_VARS and OSD_CHECKS limits
       and one past them, a weight-8 column table, a best state older than
       the newest posterior, a committed residual beside uncommitted ones,
       errors in erased rounds, a drain's final window with a seed in its
       last round, a flush and a swap request during OSD, a swap with column
       weight 9, the worst-case latency run, a code with columns in no check
       read out from the best bit after OSD and after restarts, each such
       committed decision against its prior's sign, the OSD counters and
       interrupt bits; every OSD-corrected window type is checked over GF(2) against
       its committed detectors
     - ``make test``
   * - ``test_top_osd_edges``
     - post-processing runs of two iterations, whose best state is still in
       a posterior copy when the sweep starts, and column table words of
       both types and copies read back through the table port, against the
       model and GF(2)
     - ``make test``
   * - ``test_top_runs``
     - iterations back to back at full rate on codes of two data slots per
       row (even and odd slot counts, a final window shorter than W, both
       sizes), restarts that abort the iteration in flight with OSC 1 to 4,
       and post-processing of a state credited before the window's last
       iteration in both schedules, each record against the model
     - ``make test``
   * - ``test_top_control``
     - reads of the active copy of every table while a swap is pending and
       rounds arrive, each beat equal to one of the two copies, and a DRAIN
       accepted 1, 2 and 12 cycles after the last beat of a drain's final
       record at W 2 to 4, each against the model
     - ``make test``
   * - ``test_top_loads``
     - window starts behind measurement load beats that meet on one bank
       (a weight-8 column block beside the default code, one check per
       group, the largest code with 18 checks of a beat on one bank) in both
       schedules, with OSD set, with output backpressure and with rounds back
       to back, each record against the model
     - ``make test``
   * - ``test_top_random``
     - seeded random runs: a code (the default, ``bb72`` or the weight-8
       pairs), W, C, schedule, check update, ALPHA, BETA, cap, restarts
       (with runs of one to three iterations and 8 to 15 restarts),
       OSC, OSD, governor and costs, ingest and rate settings, noise level,
       stream faults, round gaps and bursts, output backpressure, and host
       events at random times (drain, flush, ENABLE clear, swap, refused
       swap, register, counter and table reads, counter and interrupt
       clears, CRC_CLEAR). Swaps mostly change the check update, the
       schedule or OSD. About half of the unbounded runs change the code,
       the noise table, W and C at once by a swap under FLUSH, some after a
       drain, and continue with a stream of the new code. A swap to
       another code without FLUSH must be refused (section 9.5), and heavy
       backpressure is drawn with a drain and a flush while it lasts. Every
       record and read is compared with the model, every planned swap must
       have its planned outcome in the model, which decides each SWAP and
       FLUSH outcome by sections 9.5 and 11.2 from the record offers and
       closing beats seen at the ports (half of the flush, disable and swap
       events are placed right at the end of a readout, beside the next
       record's first offer), and the record counts and
       stream counters read mid-run, the latency bound on the windows of
       the bounded configuration with the output ready, the final
       LATENCY_MAX, and GF(2) on every converged and OSD-corrected window
       type are checked. Rounds overflow the ring by the rule of section
       4.6 of the specification at the cycles of the ring head that
       ``tb_top`` logs, each of which must fall between the close of its
       window's last round and the window's record. A directed run sends
       rounds 12 to 35 at 60-cycle spacing after a final window of rounds 0
       to 11, of which only round 35 must overflow, with the ring head at
       round 11 before round 12 arrives. Four seeds in CI, and with
       ``TOL_LONG=1``
       ``TOL_RANDOM_SEEDS`` longer ones (48 by default) and
       ``TOL_RANDOM_BOUNDED_SEEDS`` longer ones of the bounded configuration
       with the output ready (8 by default). The log path of ``tb_top`` is
       checked as well: two runs of one plan name at once, a record beat in
       the cycle of DONE, and the parser stopping at a damaged line. A
       short case of the random runs reads the row table while rounds wait
       for the next window
     - ``make test``
   * - ``test_top_budget``
     - a restart followed by a fall of the budget limit, from a closed round
       (BACKLOG) and from a newly queued window, with the fall placed before,
       during and after the restart's drain: the new run's first iteration
       refused, the restart counted and the best earlier state committed,
       each against the model; a window stopped by the queue of its own W
       and C while a swap to another geometry is pending
     - ``make test``
   * - ``test_top_resync``
     - a counter restart whose resynchronization the round-token bucket
       refuses until a refill, and the same with CONFIRM written as 0, which
       must act as CONFIRM 1, each against the model
     - ``make test``
   * - ``test_top_collide``
     - requests that meet in one cycle and one cycle apart on each side: a
       register read and write, a counter clear or W1C and its event, ENABLE
       and FLUSH beside beats, a table beat beside SWAP and beside CRC_CLEAR,
       an AXI4 read and write of one word, a drain beside the beat that opens
       a round, a swap at and one cycle past the limits of section 9.5 with
       the engines idle, a window queued and the output stalled, drain and
       flush in one write and the other drains without effect with the
       DRAIN interrupt bit, a flush from three cycles before a record's
       first beat to three after it with the output ready and stalled,
       shadow writes while windows decode, a round token and the IDLE
       timeout beside a beat, a swap while a drain is pending, the tables
       written again right after a refused swap while its window's record
       is still to come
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
     - with OSD enabled, 500 windows of the engine RTL against the model, then
       the bit-exact and float64 failure rates over 20,000 windows (section
       2.1)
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

2.1 Decoding quality
--------------------

``make quality`` runs the gross code at W = 12 and C = 6 in the reset
configuration with CFG_ALGO.OSD set (``dv/quality/quality.py``). Every window
runs without a cycle budget, so BP runs up to the cap of 24 iterations and
OSD is never refused for lack of L_osd. The run has three parts, and each
part can be run alone with ``--part``, which never passes.

The noise point is the sigma, the same for data and ancilla modes, at which
the float64 model with OSD fails about 1 % of windows. It is found with
``--search``, which runs the float64 model at the given sigmas and
interpolates the rate log-linearly, and it is kept in the script. The sweep
fails when the float64 rate falls outside 0.67 % to 1.5 %, because the ratio
is then judged at the wrong point.

The RTL part takes the X and Z windows of the first 500 sweep windows of the
bit-exact model and runs them through ``tb_engine`` with ``+osd=1`` and the
column table loaded. Every done record, the four OSD fields after it and every
readout decision must equal the model. The block code of the model must also
agree with its compiled kernel on each of those windows, OSD included.

The sweep slides both models with OSD over 20,000 windows of ground truth
(streams of 302 rounds) and counts the logical failures by the rule of
``floatmodel``. The bit-exact rate must be at most 1.25 times the float64
rate. Beside it, with no target, the run gives the rates of both models with
OSD clear and of the ldpc package's BP+LSD decoder on the same windows. A
missing ldpc package fails the run at its start.

The ldpc decoder (``BpLsdDecoder``) is slid over the same streams as the
models, with its own Pauli frame and carry-in, and judged by the same rule.
The following table gives how each window is handed to it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Setting
   * - check matrix
     - spacetime matrix of the window, check (j, t) over the data columns of
       row j in round t and the measurement errors f(j, t - 1) and f(j, t),
       variables in the order of the model's priors
   * - priors
     - float64 LLRs L of the window, as the float64 model decodes them
   * - channel
     - hard decision y = (L < 0), error probability 1 / (1 + exp(abs(L))),
       syndrome of the detectors plus H y, result y plus the decoded error
   * - BP
     - minimum-sum, scaling 0.75, serial schedule, 24 iterations
   * - LSD
     - LSD_0, order 0

A run in parts, as when the RTL is shared among machines, uses
``--rtl-from`` and ``--rtl-windows`` to run a range of sweep windows, and
``--beside-windows`` to shorten the figures beside. ``--part ldpc`` gives
the ldpc rate alone. ``--osd 0`` runs the
same parts with OSD clear at its own noise point. Reports are written to
``build/quality``.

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
     - ``test_gkp_llr``, ``test_ingest_cover``
   * - LLR saturated at both signs (posterior)
     - ``test_msgmem``
   * - noise entry clamped low and high
     - ``test_gkp_llr``, ``test_top``
   * - round with every sample clipped, absent round
     - ``test_model``, ``test_ingest_cover``, ``test_top``
   * - repeated round tag, late round, out-of-order rounds
     - ``test_model``, ``test_top``
   * - single corrupted tag bit, within and beyond the gap limit
     - ``test_model``, ``test_ingest_cover``, ``test_top``
   * - counter restart and forward jump followed after CONFIRM rounds
     - ``test_model``, ``test_top``
   * - tag advancing on every beat (held beats), token bucket empty
     - ``test_model``, ``test_ingest_cover``, ``test_top``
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
   * - flooding convergence
     - ``test_engine``
   * - best state older than the last state (best-decision bit read out)
     - ``test_engine``
   * - oscillation, restart with decimation, restart count reached
     - ``test_model``, ``test_engine``
   * - two equal-weight degenerate errors resolved deterministically
     - ``test_top_modes``
   * - window stopped by the budget, zero-iteration window
     - ``test_top``, ``test_cover_engine``
   * - window whose budget is limited by a queued window's deadline
     - ``test_top_modes``, ``test_top_budget``
   * - iteration admitted exactly at D - T - I - P, last write at D - T,
       with T the window's tail of section 6.6
     - ``test_budget``
   * - restart whose new run's first iteration is refused because the limit
       fell during the restart's drain
     - ``test_model``, ``test_top_budget``
   * - OSD sweep satisfied, OSD corrected, OSD failed on an inconsistent
       system
     - ``test_osd``
   * - OSD failed on more than OSD_CHECKS seeds, on more than OSD_VARS
       seeds, on more than OSD_VARS cluster variables and on more than
       OSD_CHECKS cluster checks
     - ``test_osd``
   * - OSD aborted by a flush during the sweep and after it, flush in the
       cycles around ``o_done``
     - ``test_osd``
   * - OSD skipped because L_osd does not fit the budget
     - ``test_cover_osd``
   * - elimination column with a pivot, column skipped without one
     - ``test_osd``
   * - exactly OSD_VARS and exactly OSD_CHECKS seeds, exactly OSD_VARS
       cluster variables, exactly OSD_CHECKS cluster checks, every seed
       record in use
     - ``test_osd``
   * - table swap requested mid-window, shadow write during a pending swap
     - ``test_top``
   * - swap refused for CRC, geometry and size change without flush
     - ``test_csr_unit``, ``test_top``
   * - drain at W 12, C 1 with backlog, late drain
     - ``test_model``, ``test_top``
   * - flush with beats during it and a size-changing swap
     - ``test_top``
   * - output backpressure over a whole record
     - ``test_cover_top``
   * - reset in mid-traffic, access in the first cycle after reset
     - ``test_top``
   * - counter write and event in one cycle, W1C and event in one cycle
     - ``test_csr_unit``
   * - partial mask writes merged in order, beside a mask read and during
       the fold
     - ``test_csr_unit``

Three rows describe cases that cannot occur where they first seem to arise.
The LLR of ``tol_gkp_llr`` never saturates. Cq is clamped into [1986, 17872]
at write, so even - odd lies within +/-17,697 (LLR +/-277) for every X, far
inside the saturation threshold of 32,736 (LLR 511), and
``test_llr_largest_magnitude`` checks this bound on the model and drives the
extreme beats. Saturation at both signs is therefore covered where a
posterior is written in ``tol_vnp``. A tag that advances on every beat
creates no round (rule 6 of section 4.3 of the interface specification). The
beat that creates a round confirms the held beat and is accepted, not held,
so the next beat finds no held beat to confirm. The row is covered as held
beats that replace each other, each dropped as CORRUPT_TAG. A flooding
iteration is granted only when no earlier iteration of the run is undecided,
so no next iteration is granted or in flight when a flooding convergence is
decided, and no writes are ever dropped for it. The row is covered as
flooding convergence alone. None of these cases has a cover point where it
cannot occur, since that point could never be hit and the report has no
exclusion for cover points.

4 Mutants
=========

``dv/mutants/mutants.tsv`` holds 52 one-line RTL faults. These are deliberate
test bugs, each applied by ``make mutants`` to its own copy of ``rtl/`` and run
against the test named in its row, never switched into the product. The lines
are drawn with ``shuf`` from a fixed random source by ``dv/mutants/draw.py``,
half from control logic and half from datapath logic, in proportion to each
unit's lines, and each line gets the first operator of a fixed list that
applies. A unit's rows are drawn when its RTL first lands with passing tests,
and later draws only add rows. A row leaves the table only when its file does
not elaborate or its line is gone.

The 32 rows M01 to M33 cover the units of release 1.0. The 16 rows M34 to M49
were drawn for post-processing, eight over every line of ``tol_osd`` and its
submodules and eight over the lines that the post-processing work changed in
``tol_graph``, ``tol_iterctl`` and ``tol_csr``. ``draw.py --since`` restricts a
draw to such lines, and its usage names the base commit. ``tol_cnp`` has no
changed line, and the two changed lines of ``tol_vnp`` that an operator fits
earn no row in proportion. Each row names the smallest test expected to catch
it, which is ``test_top_osd`` for a line that only post-processing reaches.
The four rows M50 to M53 were not drawn. They were written for the cycle
budget's write phase, the restart's second write phase, the tail of a final
window and the staged queue limit (rows C-29 and C-30 of the design review),
one fault on each.

A mutant that survives needs a new test or an equivalence proof, and at most
two are waived, each with its reason in ``dv/mutants/waivers.tsv``. A survivor
listed in ``dv/mutants/proofs.tsv`` is then compared with ``rtl/`` by eqy on
the module named there, with its unchanged submodules as black boxes and one
partition per module, and it counts as equivalent only when eqy passes. The
same configuration failed on a copy of ``tol_csr`` whose ``count_clear`` term
had ``||`` in place of ``&&``, so it does find a difference there.
``dv/mutants/ci_units.txt`` lists the units whose rows run in CI, and
``run_mutants.py --rows`` runs chosen rows.

M39 extends a loop past the end of its arrays. Verilator gives such a read a
random value (``--x-assign unique``), as synthesis may resolve the same
unknown either way, so ``test_osd`` kills it.

The following table gives the outcome of the rows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rows
     - Outcome
   * - M01 to M33
     - 31 killed in the CI run of section 8.4. M05 survived and is proved
       equivalent by eqy.
   * - M34 to M41 (``tol_osd``)
     - 7 killed by ``test_osd``. M38 is waived, because its stale row of the
       elimination array is cleared by the next start before it is read.
   * - M42 to M47 (``tol_graph``, ``tol_iterctl``)
     - M43 killed by ``test_engine`` (cycle watchdog), M42, M45 and M46 by
       ``test_top_osd``. M44 and M47 survived ``test_top_osd::test_schedules``
       and are killed by the cases of ``test_top_osd_edges`` that their rows
       now name: M44 by reading the column table back (cycle watchdog), M47
       by two-iteration runs, which leave the best state in its copy.
   * - M48 and M49 (``tol_csr``)
     - M48 killed by ``test_csr_unit``. M49 survived and is proved equivalent
       by eqy.
   * - M50 to M53 (``tol_iterctl_budget``, ``tol_iterctl``, ``tol_window``)
     - M50 and M51 killed in ``test_budget`` by the assertions
       ``a_iter_fits`` and ``a_restart_fits``, M52 by the window one cycle
       before the edge of ``test_budget::test_iteration_at_budget_edge[final]``,
       which must refuse the iteration, and M53 by the latency bound in
       ``test_top_budget::test_swap_to_smaller_window``. M52 survived
       ``test_top_budget::test_tail_at_budget_stop``.

The rows whose lines moved in ``tol_iterctl`` were run again on the design
as committed with ``run_mutants.py --rows M29,M30,M46,M47 --jobs 2``, and all
four were killed, as the following table gives.

.. list-table::
   :header-rows: 1
   :widths: 12 64 24

   * - Row
     - Killed by
     - Time
   * - M29
     - ``test_engine::test_engine[layered_ms_s15]``, iterations of window 2
     - 47 s
   * - M30
     - ``test_engine::test_engine[restarts_osc]``, decisions of window 0
     - 719 s
   * - M46
     - ``test_top_osd::test_schedules[layered]``, OSD fields of record 7
     - 156 s
   * - M47
     - ``test_top_osd_edges::test_short_runs``, OSD fields of all 8 records
     - 1,206 s

The new rows were run with ``run_mutants.py --rows`` on the shared eight-core
machine at a load of about 25 to 30, so their times are upper bounds. A
``tol_osd`` row took 39 to 101 s (460 s for the eight), the ``tol_csr`` rows
29 s and 69 s, and the eqy proofs of M05 and M49 about 40 s of processor time
each. A row on ``tb_top`` or ``tb_engine`` took 815 to 2,860 s, almost all of
it in its build and the top-level simulations, so the rows on
``test_top_osd`` set the time of ``make mutants`` on a two-core machine.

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
restarts. Its iterations are never cut and are longer than the write latency,
so the drop of an unpaired first word, the realignment at a new run and the
forwarding of buffered words into a fetch are left to the message memory
proof of section 6. It found that the idle cycle of an odd iteration must come before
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
property, which must be caught by an assertion that the fault table of
``formal/README.md`` accepts for it. That file gives every task with its
result, kind, depth and time, the assumptions of every harness and the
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
       writes last by the deadline less the window's tail
     - unbounded, k-induction depth 6
   * - ``tol_iterctl_measure``
     - the write phase covers the span from the acceptance of every
       iteration's last slot to its last write
     - unbounded, k-induction depth 12
   * - ``tol_ingest``
     - rounds in consecutive ring slots, later beats of a round in its slot
       and on its noise copy, no round into a full ring
     - bounded, depth 14 and 16
   * - ``tol_osd_elim``
     - at 4 variables by 6 checks and at 5 by 8, the flips of a result
       reported consistent satisfy every loaded row, and at 4 by 6 a system
       reported inconsistent has no solution
     - complete for one run, k-induction depth 24 and 29
   * - ``tol_msgmem_msg``
     - at MSG_WORDS 4 and 8 with one lane, R_old of a slot read after the
       first iteration of its run is the word last written to the slot,
       across cut iterations, new runs and iterations at full rate
     - unbounded at MSG_WORDS 4, bounded, depth 16 at MSG_WORDS 8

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
iteration only when that iteration writes last by the deadline less the
window's tail, and begins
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

Lines and branches must each reach 90 %, over ``rtl/`` and over the files
of ``tol_osd`` on their own, and every cover point of section 3 must be hit.
The report also fails when the data does not come from one whole, passing
run of ``dv/tests`` on the current RTL, when a run left no
data file (except a run that its test requires to stop on an error), when a
line of the data does not parse, when an exclusion has no reason or matches
no point, or when a point that an exclusion other than assertion code takes
was reached. Verilator 5.052 never counts an arm whose only statement is a
``return``, so such arms stay missed and the report marks them.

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
   * - the constant functions of ``tol_ram_1p`` and ``tol_ram_1r1w`` (macro
       choice), ``tol_cnp_row`` (tree levels) and ``tol_crc32`` (XOR masks)
     - evaluated at elaboration to size an instance and never called while a
       testbench runs, and the report fails if one of their points is reached
   * - the ``default`` arms of the state machines of ``tol_commit`` (record),
       ``tol_csr_table`` (writes) and ``tol_graph_tables``
     - every encoding of the state register is a named state with its own
       arm, so no value selects the arm, and the report fails if it is reached
   * - the ``default`` arm of the state machine of ``tol_iterctl``
     - the case is clocked in the block that resets the state and assigns it
       only named states, so no clock edge after reset selects the arm, and
       the report fails if it is reached
   * - the saturation of the stale count of ``tol_iterctl``
     - the count is cleared when a window or a run starts and grows by at
       most one a decision, and a run has at most CAP (255 or less)
       decisions, so it never exceeds 253 where it is read
   * - the ``default`` arm of the state machine of ``tol_osd``
     - as for ``tol_iterctl``, the case is clocked in the block that resets
       the state, and the report fails if the arm is reached
   * - the padding leaves of the adder trees of ``tol_osd_checks``,
       ``tol_osd_seeds`` and ``tol_osd_vars``
     - each tree is sized to the next power of two of COL_CHECKS_MAX, NCP or
       VARS, which are powers of two in every build of the suite, so no leaf
       is padding
   * - the implicit ``else`` of the accepted-beat bitmap update in
       ``tol_ingest`` when a round is created
     - a created round always accepts the confirming beat, so the test
       inside the creation branch is always true

Coverage is part of CI (section 8). The first whole-suite run with coverage
(``make test TOL_COVERAGE=1`` and ``make coverage TOL_COVERAGE=1``) measured
98.0 % of lines and 95.3 % of branches, with 51 of the 57 cover points of the
plan at that time hit, before the cover tests and the exclusions above were
added. Its three failed tests, its missed points and their handling are
given in ``dv/coverage/README.md``.

8 Continuous integration
========================

``.ci/run`` installs the Python packages and then runs the test command
``make lint elab formal test coverage mutants TOL_COVERAGE=1``. The suite
(``make test``) starts first, because its ``tb_top`` and ``tb_engine`` builds
and the top-level simulations after them are the longest chain of the run.
``make formal``, and ``make lint`` followed by ``make elab``, run beside it in
the background, and their logs are printed at the end. ``make coverage``
follows the suite, and ``make mutants`` runs last, once lint and elaboration
are done. Every target runs even when an earlier one has failed, so one run
shows every result, and CI fails when any target fails.

``build/ci_times.txt`` keeps the wall-clock time, the processor time and the
exit status of each target. The processor time is that of every process the
target waited for, so the sum over the targets divided by the cores is the
least time CI can take on an idle machine with that many cores. At its end a
suite run prints the time of every test file and the wall-clock and processor
time of every testbench build it made, and each build keeps both figures in
its ``build.log`` and ``built.json``.

With ``TOL_COVERAGE=1`` the suite of ``make test`` is built with coverage,
and ``make coverage`` only merges and reports that run's data (section 7).
Coverage therefore costs no second suite run, but every testbench of the
suite is a coverage build. A coverage step that cannot run fails CI.

8.1 Parallel jobs
-----------------

The job counts are taken from the cores and the available memory of the
machine, as the following table shows.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Variable
     - Eight cores or more
     - Fewer cores
   * - ``JOBS`` of the suite
     - 4
     - 2
   * - ``TOL_BUILD_JOBS`` of the suite
     - 4
     - 2
   * - ``TOL_HEAVY_BUILDS`` of the suite
     - cores / 4, at most a build per 4 GB
     - 2, at most a build per 4 GB
   * - ``FORMAL_JOBS``
     - 2
     - 1
   * - ``JOBS`` of the mutants
     - cores less 2
     - cores
   * - ``TOL_BUILD_JOBS`` of the mutants
     - 4
     - 2
   * - ``TOL_HEAVY_BUILDS`` of the mutants
     - cores / 2, at most a build per 3 GB
     - cores, at most a build per 3 GB

Below eight cores the suite alone keeps every core busy, so formal gets one
job and the two heavy builds of the suite run together. A mutant row of
``test_engine`` runs one simulation at a time, so below eight cores as many
heavy rows as cores run at once. In the two-core run of section 8.4 they ran
one at a time, and for at least the last 12 minutes of ``make mutants`` a
single row left one core idle. Verilating
``tb_top`` or ``tb_engine`` uses one core for one to two minutes before the
compile jobs start, so two heavy builds at once keep both cores of a
two-core machine busy.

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
     - top-level simulations run at once by each top-level test file
   * - ``TOL_BUILD_JOBS``
     - 2
     - compile jobs of one Verilator build
   * - ``TOL_HEAVY_BUILDS``
     - 1
     - builds of ``tb_top`` or ``tb_engine`` at once
   * - ``FORMAL_JOBS``
     - 2
     - proof tasks of ``make formal`` at once
   * - ``QUALITY_JOBS``
     - 2
     - worker processes of ``make quality``

8.2 Order of the suite
----------------------

The suite is spread over the workers by test file (``--dist loadfile``).
``dv/tests/conftest.py`` puts the files with the longest builds and runs
first (``FIRST``), led by ``test_top_osd`` and ``test_engine``, which the
two workers of a two-core machine take first. A worker is given the next file
when two tests or fewer of its own are left. ``conftest.py`` also tells
pytest-xdist to keep that order, which it would otherwise replace by the
number of tests in each file.
When the session starts, the controller starts the ``tb_top`` and both
``tb_engine`` builds, so they run beside the light files instead of holding a
worker each. The simulations of every selected test of a top-level file are
started together when the file's first test needs them (``topenv.Batch``),
``TOL_SIM_JOBS`` at a time, those with the most cycles in their script and
stimulus first.

8.3 Builds
----------

``dv/tests/vsim.py`` keeps every Verilator build in ``build/testbenches``
under a digest of its options, the Verilator version and the text of its
sources. A test file, a pytest worker or a mutant that asks for the same
testbench reuses that build, and concurrent requests wait for the first one.
Builds of ``tb_top`` and ``tb_engine`` need about a gigabyte each, so at most
``TOL_HEAVY_BUILDS`` of them run at once. ``make mutants`` elaborates every
mutant's copy of ``rtl/`` first and then runs the mutants' tests ``JOBS`` at
a time. A row whose test builds ``tb_engine`` or ``tb_top`` is started only
while fewer than ``TOL_HEAVY_BUILDS`` such rows run, and a free worker
meanwhile takes the longest light row, so the light rows fill the cores the
heavy builds leave. A mutant shares every testbench whose sources it leaves
unchanged, and it is killed only when pytest reports a failed test.

The C++ of every build is compiled through ccache, with its cache in
``build/ccache``. ``.ci/run`` installs ccache when it is missing and says so
when it cannot, and a build without it notes that in its log. Verilator runs
in the build's object folder, where ``rtl`` and ``tb`` are links to the source
folders, so the generated code names its sources alike for every copy of
``rtl/``. A coverage build keeps absolute paths, because its points name their
files. Every generated file is compiled on its own (``--output-groups 0``), so
a mutant's build compiles only the files that its changed line alters, and
``tb_engine`` with ``TYPE`` 1 reuses most of the build with ``TYPE`` 0. The
first build of each testbench runs alone until its files are in the cache, and
in ``make mutants`` the first row of each test file runs before the other rows
of that file start.

The generated code is compiled at ``-O1`` in plain and coverage builds alike,
with functions split at 1,000 statements (``--output-split-cfuncs``), and
simulated on one thread (``--threads 1``), because the tests already run in
parallel. The following table gives the measurements of ``tb_engine``
(``TYPE`` 0) behind these choices, in processor seconds. Each build was
compiled without ccache, and each run is a ``test_engine`` case run alone on
one core of the shared eight-core machine.

.. list-table::
   :header-rows: 1
   :widths: 31 17 26 26

   * - Build
     - C++ compile
     - ``layered_ms_s30`` runs
     - ``flooding_ms_s20`` runs
   * - plain, ``-O1``
     - 416 s
     - 9.7 s, 10.5 s
     - not run
   * - coverage, ``-O1``
     - 561 s, 429 s
     - 14.2 s, 17.2 s
     - 8.6 s, 8.4 s
   * - coverage, ``-O1``, split
     - 250 s
     - 12.5 s, 17.7 s
     - 8.1 s, 8.8 s
   * - coverage, ``-O0``
     - 258 s
     - 59.4 s, 47.8 s
     - not run

The processor time of a job rose by up to half with the load of the machine,
so only figures taken under the same load are compared. The compiles of
561 s (``-O1``) and 258 s (``-O0``) ran one after the other at a load of
about 40, those of 429 s (``-O1``) and 250 s (split) at a load of about 20,
and each round of runs went back to back. ``-O0`` would save about 300 s per
cold build but makes every run three to four times longer, and the suite
runs about 30 tests on ``tb_engine``, so ``-O1`` is kept. Splitting the
functions cut the compile by 42 % with no change in run time. A coverage run
takes about 1.5 times as long as a plain one, so running the mutants on the
suite's coverage builds would cost more in their runs than it saves in their
cold plain builds, and they keep their plain builds. Verilating ``tb_engine``
takes about 60 s with or without coverage.

The Verilator runtime is compiled at ``-O3`` (``OPT_GLOBAL``) instead of the
default ``-Os``. Verilator 5.052 calls ``VerilatedContext::assertCtlGet`` out
of line at every evaluation of every assertion, and a profile of a ``tb_top``
coverage run put a quarter of its time in that call and the mask loop inside
it, which ``-Os`` leaves rolled. The runtime files are alike in every build, so
ccache compiles them once. Coverage builds also take
``dv/coverage/tb_off.vlt``, which turns line coverage off in ``dv/tb`` and in
the RAM macro models. The report counts neither, and the ``rtl/`` points and
their counts of the run below were identical with and without the file.

The following table gives the processor time of one ``tb_top`` simulation
(``resync_refused`` of ``test_top_resync``, 44,801 cycles) on each build.
The runs of one round went side by side on the shared eight-core machine, so
only figures of one round are compared.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Round
     - Build
     - Processor time
   * - 1
     - coverage, runtime at ``-Os``, counters in every file
     - 94.2 s
   * - 1
     - coverage, no counters in ``dv/tb`` and the models
     - 89.4 s
   * - 1
     - coverage, runtime at ``-O2``
     - 90.2 s
   * - 2
     - coverage, runtime at ``-Os``, counters in every file
     - 62.3 s
   * - 2
     - coverage, no counters in ``dv/tb`` and the models
     - 59.1 s
   * - 2
     - coverage, runtime at ``-O2``
     - 55.6 s
   * - 2
     - coverage, runtime at ``-O3``
     - 55.9 s
   * - 3
     - coverage, runtime at ``-Os``, counters in every file
     - 46.9 s
   * - 3
     - plain, runtime at ``-Os``
     - 41.2 s

The counters of ``dv/tb`` and the models cost about 5 % of the run, and the
runtime at ``-Os`` 4 to 11 %. A ``tb_top`` coverage run is
only about 1.15 times as long as a plain one, so the line counters are not
what makes the suite long, and the time of CI is that of the simulations
themselves. A cold ``tb_top`` coverage build without ccache took 708 s of
processor time.

8.4 Time
--------

The following table gives the targets of one run of ``.ci/run`` on a clean
clone of commit 2d0695e, under ``taskset -c 0,1`` (``nproc`` reports 2, so
the two-core job counts apply), with an empty ``HOME`` and an empty compiler
cache. The other six cores of the shared eight-core machine carried other
work at a load of about 6 to 15. CI passed in 4,019 s (67.0 minutes).

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 48

   * - Target
     - Wall-clock
     - Processor
     - Result
   * - ``lint``
     - 179 s
     - 73 s
     - passed
   * - ``elab``
     - 42 s
     - 16 s
     - passed
   * - ``formal``
     - 1,273 s
     - 587 s
     - 91 of 91 as expected
   * - ``test``
     - 2,424 s
     - 4,164 s
     - 386 passed, 3 skipped (the soak and the two long top-level variants)
   * - ``coverage``
     - 4 s
     - 3 s
     - 98.6 % of lines, 97.0 % of branches, 70 of 70 points, ``tol_osd``
       533 of 533 lines and 159 of 159 branches
   * - ``mutants``
     - 1,589 s
     - 2,381 s
     - 45 killed, 2 proved equivalent, M38 waived, of 48

Lint, elaboration and formal ran beside the suite, so the run took the time
of ``test``, ``coverage`` and ``mutants`` one after the other. The suite's
longest files were ``test_top_osd`` (1,618 s of test time), ``test_top``
(774 s), ``test_engine`` (709 s), ``test_top_collide`` (462 s) and
``test_top_modes`` (375 s). The cold coverage build of ``tb_top`` took 657 s
(485 s of processor time), and that of ``tb_engine`` 372 s (255 s). In
``make mutants`` the rows on ``tb_engine`` and ``tb_top`` ran one at a time,
and the longest was M47 (420 s). With two such rows at once (section 8.1,
commit 1c6958f), ``make mutants`` alone under the same conditions and with
an empty compiler cache passed in 1,208 s (2,402 s of processor time), 381 s
less, with the same outcome for every row. The whole of CI was not run again
with that setting. The processor seconds of the table sum to 7,224 s, or
60.2 minutes on two cores, which is just above the limit of section 8.5.
The run did not contain the tests added after that commit. On the idle
eight-core machine ``.ci/run`` of commit 8e3aea9, which has them, passed in
19.0 minutes (``make test`` 721 s and 4,596 s of processor time, ``make
mutants`` 417 s, ``make formal`` 452 s beside the suite).

``.ci/run`` of commit eb7b81c, with the wider random draw, the new directed
tests and the restructured ``tol_gkp_llr`` and ``tol_window``, passed in 34
minutes on the eight-core machine while three layouts ran beside it:
``make test`` 1,320 s (5,377 s of processor time, 428 passed, 115 skipped),
``make formal`` 447 s beside the suite (93 of 93 as expected) and ``make
mutants`` 747 s (2,792 s). It has not been run on two cores.

``.ci/run`` of commit 40d756a, with the budget's write phase and final-window
tail, the staged queue, the ring rule of a final window and the port-decided
swap and flush model of the random runs, ran for 43 minutes on the eight-core
machine beside two layouts and other simulations: ``make test`` 1,592 s
(5,813 s of processor time, 436 passed, 115 skipped), ``make mutants`` 912 s
(3,459 s, 49 killed, 2 proved equivalent, 1 waived, of 52) and ``make
formal`` 1,448 s (1,004 s). Formal gave 97 of 98 as expected, because
``iterctl.settle_osd`` passed the former time-out of 900 s per task, so that
run failed. With the time-out at 1,800 s ``iterctl.settle_osd`` passed in
485 s in a run of the ``tol_iterctl`` tasks. The processor seconds sum to
about 10,390 s, or about 87 minutes on two cores, above the 60 minutes of
section 8.5.

``.ci/run`` of commit c407dab, with the repairs of rows C-34 to C-40 of the
design review, their tests and the ``msgmem_msg`` and ``csr.bus_hold``
proofs, passed in 29 minutes on the eight-core machine beside a layout and
two syntheses: ``make test`` 1,148 s (6,379 s of processor time, 465
passed, 115 skipped), ``make formal`` 1,052 s beside the suite (1,328 s, 104
of 104 as expected) and ``make mutants`` 597 s (3,182 s, 49 killed, 2 proved
equivalent, 1 waived, of 52). The processor seconds sum to about 10,970 s,
or about 91 minutes on two cores, above the 60 minutes of section 8.5. It
has not been run on two cores.

8.5 Rules for new tests
-----------------------

CI must stay within about 60 minutes on a two-core machine. A new testbench
or test file must keep to the following rules, so that it adds its own build
and run time and nothing more:

- Every testbench is built through ``vsim.build`` and run through
  ``vsim.run``, once per parameter set, from a module-scoped fixture or a
  cached helper, so that the digest shares the build with every other test,
  worker and mutant that needs it.
- A testbench whose build needs about a gigabyte or several minutes of
  processor time, as ``tb_top`` and ``tb_engine`` do, joins ``HEAVY_TOPS`` in
  ``vsim.py`` and the builds started ahead in ``conftest.py``
  (``_heavy_builds``).
- A test file whose builds and runs take more than about five minutes of
  processor time is listed in ``FIRST`` in ``conftest.py``, in order of its
  length.
- The simulations of a top-level file are planned (``plan_<test>``) and run
  through ``topenv.Batch``, so that they run ``TOL_SIM_JOBS`` at a time.
- The suite cannot end before its longest simulation, so a file with a run
  of more than about 20 minutes of processor time on a coverage build goes
  to the front of ``FIRST``.
- The sum of the processor seconds in ``build/ci_times.txt``, divided by two,
  must stay below 60 minutes. The summaries at the end of the suite give the
  share of each test file and each build.

The following targets run outside CI because of their length: ``make
quality`` (section 2), ``make soak``, which runs the 2,000-round throughput
test of ``test_top`` with ``TOL_LONG=1``, ``make model`` and ``make synth``.


9 Layout and gate level
=======================

9.1 Layout
----------

``make pnr`` runs the stock OpenROAD flow on ASAP7 once for every unit in
``PNR_UNITS``, each in ``build/pnr/<unit>``, from ``syn/pnr/config.mk`` and
the constraints of ``syn/tol_top.sdc`` (2,604 ps, separate minimum and
maximum delays on every port taken from the clock at a flop of the design,
section 9.1.1, no timing exceptions). The unit is chosen by
``TOL_UNIT`` in the config. Synthesis uses the slang frontend with
``-noabc`` and the ABC area script, and every step is timed at the WC and BC
corners. The RAM macros named in ``rtl/`` are given to the flow as LEF and
Liberty views, with a halo of 2 um.

The block is laid out unit by unit, because ``tol_top`` is far past the
40,000 cells that route on the project machine even at its smallest size.
A unit under that count is laid out at the full size, and a larger one at a
reduced size (section 9.1.2). At the size of the lint build (``N_MAX`` 8, ``M_MAX`` 8,
``W_MAX`` 3, ``G_MAX`` 4, ``K_MAX`` 4, ``NCP`` 1, ``MSG_WORDS`` 64) the flow
synthesizes it to 753,250 cells and 16 RAM macros in ``make gate``, and
100,292 of the cells are flops. The synthesis took about 27 minutes of wall
time, with the flow's ABC step at about 11 GB, on the shared machine. On an
earlier design of 99,917 flops, counted by the names of their output nets,
16,599 of the flops were in the
``tol_osd`` of each engine, 11,186 in ``tol_window``, 9,496 in
``tol_gkp_llr`` and 7,178 in the ``tol_cnp`` of each engine.

Two hooks of the flow feed the check. ``syn/pnr/arrays.tcl`` prints the shape
of every elaborated array into the synthesis log, and ``syn/pnr/corners.tcl``
writes the worst setup and hold slack of each corner, the clock period, the
number of unrouted signal nets and the instance and macro counts after the
final report. ``syn/pnr/check.py`` then fails the run on any of the following:

1. a missing report or report section, or a line of the corner or DRC report
   that it cannot parse,
2. for ``tol_top`` and for a unit at a reduced size, array depths in the
   synthesis log that do not follow from the parameters, and for a reduced
   unit a macro type other than those of its full size,
3. arrays shrunk to one row by the flow's memory mock,
4. a clock period other than the one in the SDC,
5. an unrouted signal net or a violation left by the detailed router,
6. negative setup or hold slack at WC or BC,
7. for a unit with blocks (section 9.1.3), a block whose instances were not
   checked in synthesis, or whose abstract was not written from its final
   layout.

Every unit is laid out from the same settings, except that a block routes on
M2 to M5 only (section 9.1.3). The core is sized for 40 % utilization with a
placement density of 0.55, and the flow runs with three threads.

The units of ``PNR_UNITS`` run one after another, never two at once. The
check of each unit is written to ``build/pnr/<unit>/check.txt`` and gives
one line of ``build/pnr/results.txt`` (unit, exit status of the flow, pass
or fail), also when the flow or an earlier unit failed, and ``make pnr``
fails after the last unit if any unit failed.

The following table gives the figures of the units that passed, as printed
by the check of ``make pnr``. ``tol_crc32``, ``tol_iterctl``, ``tol_csr``,
``tol_ingest`` and ``tol_cnp_row`` (a block on M2 to M5, section 9.1.3) were
laid out on the design as committed with hold repaired to a 20 ps margin,
and ``tol_gkp_llr_lane`` and ``tol_decimate`` on earlier commits whose RTL
of these units is that of the design as committed (``tol_gkp_llr_lane``
differs since in its assertions only, which synthesis does not read).
``tol_window_fifo`` was laid out on the RTL before the port widths moved into
``tol_pkg`` functions, which was proved equivalent to the committed module
(section 9.1.3), and ``tol_osd`` on a design whose ``tol_osd`` has
changed since in its assertions only. The first run of ``tol_ingest`` on the
current design, with hold repaired to zero, left -1.1 ps of hold at BC from
a flop to a data pin of a ``fakeregfile_32x46``, whose hold time is 50 ps.
The machine was shared with
simulations, syntheses and other layouts during the runs, so the run times
are those of a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 15 9 9 9 9 9 9 9 9 13

   * - Figure
     - ``tol_crc32``
     - ``tol_iterctl``
     - ``tol_gkp_llr_lane``
     - ``tol_decimate``
     - ``tol_csr``
     - ``tol_ingest``
     - ``tol_cnp_row``
     - ``tol_window_fifo``
     - ``tol_osd`` (VARS 16, CHECKS 16)
   * - Cells after synthesis
     - 1,649
     - 8,094
     - 9,607
     - 12,276
     - 16,270
     - 11,848
     - 25,197
     - 19,686
     - 34,715
   * - Instances after layout (with buffers, tap and fill cells)
     - 4,577
     - 21,375
     - 23,774
     - 30,535
     - 43,520
     - 34,062
     - 65,644
     - 55,225
     - 84,758
   * - Macros
     - 0
     - 0
     - 0
     - 0
     - 0
     - 8
     - 0
     - 0
     - 0
   * - Design area, utilization
     - 248 um2, 42 %
     - 1,149 um2, 43 %
     - 1,240 um2, 41 %
     - 1,464 um2, 43 %
     - 2,281 um2, 42 %
     - 2,647 um2, 42 %
     - 3,925 um2, 42 %
     - 3,065 um2, 42 %
     - 4,398 um2, 40 %
   * - Setup WNS and TNS at WC
     - +1,343.3 ps, 0
     - +251.8 ps, 0
     - +836.8 ps, 0
     - +205.5 ps, 0
     - +474.4 ps, 0
     - +689.3 ps, 0
     - +1,019.0 ps, 0
     - +794.4 ps, 0
     - +913.0 ps, 0
   * - Hold WNS and TNS at WC
     - +115.0 ps, 0
     - +30.8 ps, 0
     - +30.5 ps, 0
     - +31.0 ps, 0
     - +62.2 ps, 0
     - +31.4 ps, 0
     - +56.4 ps, 0
     - +80.4 ps, 0
     - +24.8 ps, 0
   * - Setup WNS and TNS at BC
     - +1,601.0 ps, 0
     - +694.4 ps, 0
     - +1,374.8 ps, 0
     - +1,112.7 ps, 0
     - +848.0 ps, 0
     - +990.7 ps, 0
     - +1,439.9 ps, 0
     - +1,342.5 ps, 0
     - +1,449.9 ps, 0
   * - Hold WNS and TNS at BC
     - +55.1 ps, 0
     - +27.2 ps, 0
     - +29.0 ps, 0
     - +31.8 ps, 0
     - +42.8 ps, 0
     - +14.5 ps, 0
     - +27.3 ps, 0
     - +51.5 ps, 0
     - +27.0 ps, 0
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Unrouted signal nets
     - 0 of 1,821
     - 0 of 8,614
     - 0 of 9,524
     - 0 of 14,455
     - 0 of 17,133
     - 0 of 13,097
     - 0 of 25,282
     - 0 of 21,115
     - 0 of 33,215
   * - Run time of the flow steps
     - 9.5 min
     - 20.5 min
     - 21.0 min
     - 54.2 min
     - 29.2 min
     - 73.8 min
     - 71.4 min
     - 78.7 min
     - 72.2 min
   * - Peak memory of a step
     - 1.36 GB
     - 3.38 GB
     - 3.16 GB
     - 8.28 GB
     - 5.89 GB
     - 4.73 GB
     - 8.29 GB
     - 6.79 GB
     - 10.69 GB
   * - Check
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass

``tol_ingest`` passes with the port delays of section 9.1.1. Its clock tree
synthesis found 190 endpoints below zero hold slack and inserted 389 hold
buffers, and global routing inserted 37 more. With the port delays taken
from the ideal edge, its hold repair had stopped at the flow's buffer limit
(``RSZ-0060``) after 2,626 buffers, also with the core sized for 55 %. Its
queue is tiled on eight ``fakeregfile_32x46`` macros. ``tol_cnp_row`` passes
with no hold buffer inserted at clock tree synthesis or global routing.
``tol_osd`` was laid out at its reduced size. ``tol_gkp_llr``'s own logic,
``tol_window_store`` (two attempts, section 9.1.3), ``tol_window_load`` (a
first run stopped in detailed routing with 3,883 violations after its second
pass), the
own logic of ``tol_window``, ``tol_cnp``, ``tol_vnp``, ``tol_graph``,
``tol_msgmem`` and ``tol_commit``, and ``tol_top`` as a whole, have no layout
on the current design.

9.1.1 Port delays and the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every port delay of the SDC is taken from the clock pin of one flop of the
design being timed (``-reference_pin`` of ``set_input_delay`` and
``set_output_delay``), the standard-cell flop that comes first by instance
name. Before clock tree synthesis that pin sees the ideal edge, so
``make synth`` and the early layout steps time the ports exactly as with the
edge itself. After clock tree synthesis the port delays move with the
insertion delay at that pin, as they would in ``tol_top``, where the flops
that drive and receive a unit's ports hang on the same balanced tree. A
design without a standard-cell flop keeps the clock edge, and macros are
never the reference because they are placed apart from the logic.

With the port delays taken from the ideal edge, every input that goes
straight to a flop missed hold by the insertion delay after clock tree
synthesis, and the flow padded it with delay buffers (973 in
``tol_iterctl``, 1,010 in ``tol_decimate``). In ``tol_ingest`` the insertion
delay was 288 ps at WC and 195 ps at BC, 599 endpoints were below zero, and
the hold repair stopped at the flow's buffer limit. The skew between the
reference flop and the other flops of the tree is what remains for the
hold repair at the ports. The layouts of ``tol_crc32``, ``tol_iterctl``,
``tol_decimate`` and ``tol_csr`` in the table above were run with the port
delays taken from the ideal edge.

9.1.2 Reduced sizes
~~~~~~~~~~~~~~~~~~~

A unit past about 40,000 cells is laid out at a reduced set of its own
parameters, named ``TOL_PARAMS_<unit>`` in ``syn/pnr/config.mk``. A reduced
set keeps every pipeline stage of the unit and every macro type of its full
size, which ``TOL_MACRO_TYPES_<unit>`` lists for the check. The engine units
keep fewer lanes than the 64 of the full size. Their lanes are copies of one
another, and no parameter other than ``NCP`` brings them under the limit.
``N_MAX`` is cut with ``NCP`` so that a bank's words still fit the 9-bit bank
address. ``tol_osd`` is laid out whole, with its own logic, ``tol_osd_seeds``
and ``tol_osd_write``, at 16 variables and 16 checks. It has no macros at any
size. The flow's synthesis gives 43,703 cells at 16 variables and 32 checks
and 39,991 at 16 and 24, which leaves no room for a change of the design,
so the check list is cut to the size of the variable list.

The following table gives each reduced set with the cell count and macros
of the flow's synthesis step (``make pnr``, first step) at that set.

.. list-table::
   :header-rows: 1
   :widths: 16 24 26 12 22

   * - Unit
     - Full size
     - Reduced set
     - Cells
     - Macros
   * - ``tol_osd``
     - ``VARS`` 64, ``CHECKS`` 128
     - ``VARS`` 16, ``CHECKS`` 16
     - 34,715
     - none
   * - ``tol_vnp``
     - ``NCP`` 32
     - ``NCP`` 8
     - 29,380
     - 11 ``fakeregfile_64x64``
   * - ``tol_graph``
     - ``NCP`` 32, ``N_MAX`` 1,152, ``M_MAX`` 576
     - ``NCP`` 8, ``N_MAX`` 384, ``M_MAX`` 256
     - 41,114
     - 30 ``fakeregfile_128x64``, 4 ``fakeregfile_32x46``
   * - ``tol_msgmem``
     - ``NCP`` 32, ``N_MAX`` 1,152
     - ``NCP`` 4, ``N_MAX`` 192
     - 30,853
     - 3 ``fakeram7_256x256``, 32 ``fakeregfile_128x64``, 4
       ``fakeregfile_64x64``
   * - ``tol_commit``
     - ``N_MAX`` 1,152, ``M_MAX`` 576
     - ``N_MAX`` 576, ``M_MAX`` 288
     - 30,152
     - 18 ``fakeregfile_128x64``

``tol_msgmem`` is laid out whole, with its arbiter, banks and crossbar muxes.
``W_MAX``, ``G_MAX`` and ``K_MAX`` keep their full values in every set.

``tol_gkp_llr`` and ``tol_window`` have no reduced set under the limit, and
both are laid out over blocks, ``tol_gkp_llr`` over its lane module and
``tol_window`` over its stores, load stages and load FIFOs. The figures below
come from the flow's synthesis step, some with the modules of the unit kept
apart (``SYNTH_HIERARCHICAL=1``, which gives each module's own cells and
slightly more cells in all than a flat synthesis).

``tol_gkp_llr`` has no lane parameter, and its only parameter left 75,612
cells at ``SAMPLES_MAX`` 520, the smallest size that keeps its tables on
``fakeregfile_128x64``, while its lanes were written inline in its ``g_lane``
loop. With its modules kept apart, its own logic was then 63,393 cells beside
24 ``tol_lse`` of 828 to 961 cells. Each lane is now an instance of
``tol_gkp_llr_lane``, which holds the wrap, product, energy, LSE and rounding
stages of one lane with its three ``tol_lse``. ``tol_gkp_llr`` keeps the noise tables, the item delay and the
host reads, and it selects each lane's noise entry and erase bit, so the
eight lane instances carry one parameter set, the defaults of the lane. A
lane is laid out once at the full size, and the own logic of
``tol_gkp_llr`` at the full size over eight lane blocks (section 9.1.3).

The following table gives the figures of the flow's synthesis step (the
first step of ``make pnr``) for both, each at the full size.

.. list-table::
   :header-rows: 1
   :widths: 30 20 14 12 24

   * - Design
     - Parameters
     - Cells
     - Flops
     - Macros
   * - ``tol_gkp_llr_lane``
     - defaults
     - 9,607
     - 830
     - none
   * - ``tol_gkp_llr``, lanes as black boxes
     - ``SAMPLES_MAX`` 1,728
     - 9,213
     - 2,085
     - 16 ``fakeregfile_128x64``

The cell count of ``tol_gkp_llr`` includes its 16 macros and its eight lane
instances, which ``syn/pnr/blocks.tcl`` found to carry the 18 parameters of
the default lane. Its synthesis target stops after the netlist and the
statistics, because the database that follows needs the LEF of the lane's
abstract.

A sequential equivalence check shows that the split changes no output of
``tol_gkp_llr`` in any cycle at ``SAMPLES_MAX`` 16, the size of the lint
build (``N_MAX`` 8 plus ``M_MAX`` 8). The version before the split is taken
with ``git show 033799d:rtl/tol_gkp_llr.sv`` into a folder outside the
repository. Each version is read by Yosys, flattened with its lanes,
``tol_lse`` and RAM wrappers, and written as AIGER with every flop starting
at zero::

   read_slang -D SYNTHESIS --ignore-assertions --compat=vcs --top tol_gkp_llr \
     -G SAMPLES_MAX=16 <sources>
   hierarchy -check -top tol_gkp_llr
   proc; flatten; memory; opt_clean; async2sync; techmap; opt -fast; dffunmap
   setundef -undriven -zero; setundef -init -zero; aigmap; opt_clean
   write_aiger -symbols <version>.aig

ABC then builds the miter of the two netlists, with inputs and outputs
matched by name, and proves it with ``yosys-abc -c "miter old.aig new.aig;
dprove -E 100000 -v"``. The following table gives the results.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Figure
     - Result
   * - Each netlist
     - 9,942 flops, 273 inputs, 224 outputs
   * - Bounded check
     - no difference in 19 cycles
   * - Induction
     - sequential cleanup and retiming left 4,279 of the 19,884 flops of the
       miter, and latch correspondence merged every one of them
   * - Split version
     - ``Networks are equivalent`` (2.2 s), and the same from ``dsec``
   * - Negative control
     - ``Networks are not equivalent``, miter output asserted in cycle 14

The negative control is a copy of the split RTL in which the lane inverts
bit 0 of the sample between stages 1 and 2 (``x2_r <= x1_r ^ X_W'(1)``).
With the default conflict limit of the bounded check (2,000) the bounded
check gave up on the control, and ``dprove`` had not decided it after three
minutes, so the limit is raised to 100,000. The check compares the two
versions from the all-zero state only.

``tol_window`` is laid out at the full size over blocks (section 9.1.3).
Each of its two types has a store, load stages and a load FIFO, which
``tol_window`` instantiates directly, so that the flow has one level of
blocks. The store (``tol_window_store``) holds the write stage, the beat
bitmaps, the RAM wrappers and the load sequencer. The load stages
(``tol_window_load``) read the RAM and erase missing beats, align the lanes
across two words and form the priors and detectors. The load FIFO
(``tol_window_fifo``) holds five beats, and the store issues a read only
against a free entry. The two instances of each module carry its default
parameters. The round tracking, the window queue, the read-out units and
the per-type glue stay in the own logic of ``tol_window``.

The following table gives the cell count and macros of the flow's synthesis
step for each block at the full size and for the own logic of
``tol_window`` over the six blocks as black boxes (``make pnr``, first step,
run alone with ``NUM_CORES=2``).

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Module
     - Cells
     - Flops
     - Macros
   * - ``tol_window_store``
     - 10,756
     - 1,257
     - 96 ``fakeregfile_128x64``, 5 ``fakeregfile_32x46``
   * - ``tol_window_load``
     - 35,248
     - 3,247
     - none
   * - ``tol_window_fifo``
     - 19,686
     - 3,932
     - none
   * - ``tol_window``, own logic
     - 19,854
     - 2,185
     - none, 2 instances of each block

The synthesis of the own logic stops after the netlist is written, because
the block abstracts do not exist before the block layouts. ``blocks.tcl``
found two instances of each block with the parameters of its default
instance.

Before the split, each type was one module of 65,985 cells. The split moves
code and adds no stage. It was proved equivalent cycle for cycle to the
design before it, taken with ``git show 010d4e3:rtl/<file>`` into a folder
outside the repository, with ``tol_window`` as the top and every module below
it flattened, at the lint size (``N_MAX`` 8, ``M_MAX`` 8, ``W_MAX`` 3,
``NLANE`` 2) and at ``N_MAX`` 16, ``M_MAX`` 16, ``W_MAX`` 12, ``NLANE`` 16.
Yosys joined the two versions into one miter, with every flop starting at
zero::

   read_slang -D SYNTHESIS --ignore-assertions --top tol_window <parameters> <old>
   hierarchy -top tol_window; proc; flatten; rename tol_window gold; design -stash gold
   read_slang -D SYNTHESIS --ignore-assertions --top tol_window <parameters> <new>
   hierarchy -top tol_window; proc; flatten; rename tol_window gate; design -stash gate
   design -copy-from gold -as gold gold; design -copy-from gate -as gate gate
   miter -equiv -flatten gold gate miter; hierarchy -top miter
   memory -nomap; memory_map; techmap; async2sync; dffunmap
   setundef -undriven -zero; setundef -init -zero; aigmap; opt_clean
   write_aiger -zinit miter.aig

``yosys-abc -c "read_aiger miter.aig; strash; dprove -v"`` then proved the
miter. The reset input is free, so the proof covers every input sequence
from that state. The following table gives the results.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Size
     - Flops of the miter
     - Split as committed
     - One constant bit changed
   * - Lint size
     - 23,182
     - equivalent, 3.7 s
     - not equivalent, output asserted in frame 18
   * - ``N_MAX`` 16, ``M_MAX`` 16, ``W_MAX`` 12, ``NLANE`` 16
     - 43,758
     - equivalent, 11.3 s
     - not equivalent, output asserted in frame 19

The store, load stages and load FIFO behind a wrapper with the ports of the
former ring were also proved equivalent to the former ring alone, in the same
way, at the full lane count (``N_MAX`` 64, ``M_MAX`` 64, ``NLANE`` 64, 76,242
flops, 23.2 s), and the copy with the changed bit failed there in frame 6.
The wrapper was a scratch file and is not part of the design.

The port widths of the window modules were later moved into ``tol_pkg``
functions, and the window start rule, the drain point and the fields of the
window in decode into ``tol_window_start``, which the flow flattens into the
own logic of ``tol_window``. Each changed module (``tol_window_store``,
``tol_window_load``, ``tol_window_fifo``, ``tol_window_readout`` and
``tol_window`` with ``tol_window_start``) was proved equivalent to its
version before that change in the same way at both sizes above, and a copy
with one changed statement failed each proof. ``tol_osd``, whose change is
the constant of an assertion, was compared by the elaborated parameters of
``tol_top`` (``slang --ast-json``), which differ only in the removed unused
local parameters and the new ones.

The changed copy compares the round of the first-round flag
(``o_first``) of the store with 1 instead of 0, so the carry-in of the
previous read-out is applied to the second round of a window. Note that
``dsec`` with a single network compares that network with itself and reports
a miter with a fault as equivalent, so the miter was proved with ``dprove``.

9.1.3 Blocks
~~~~~~~~~~~~

``tol_cnp``'s own logic is laid out at the full size with its 32 rows as
blocks, ``tol_gkp_llr``'s with its eight lanes and ``tol_window``'s with the
store, load stages and load FIFO of both types (section 9.1.2). The blocks of
a unit are listed in ``TOL_BLOCKS_<unit>`` of ``syn/pnr/config.mk``. Each
block is the abstract of its own layout in the same build folder, a LEF and
one Liberty model per corner, which ``make pnr`` writes with the flow's
``generate_abstract`` after the block's layout passes. A block must
therefore come before its parent in ``PNR_UNITS`` (``tol_cnp_row`` before
``tol_cnp``, ``tol_gkp_llr_lane`` before ``tol_gkp_llr``), and a failed block
layout fails its parent.

Synthesis reads the rows as black boxes. The frontend writes every parameter
of a row, derived ones included, onto each instance, and the flow's timer
refuses parameters on an instance of a Liberty cell (``STA-0171``).
``syn/pnr/blocks.tcl`` therefore elaborates one default instance of the
block, requires every instance in the unit to carry exactly its parameters,
and removes them. The rows that ``tol_cnp`` instantiates are thus the row
that was laid out at its defaults. The Liberty models of the blocks are not
given to synthesis, because Yosys checks instance parameters against a
Liberty cell before that step. A trial with ``RES_EDGES`` 12 on ``tol_cnp``
stopped in synthesis on the first row.

A block is laid out with the platform's block power grid, which has its
power pins on M5. The grid of the parent (``syn/pnr/pdn_blocks.tcl``) reaches
the blocks from M6 and the RAM macros from M5 down to their pins on M4. The
platform's own grid for a design with blocks connects every macro from M5 to
M6, which leaves the RAM macros unconnected, and the default grid leaves the
blocks unconnected (``PDN-0233``). The platform's block grid defines no macro
grid, so a block with RAM macros (``TOL_RAM_BLOCKS``, at present
``tol_window_store``) takes ``syn/pnr/pdn_block_rams.tcl``, the same grid
with the RAM macros connected from M4 to M5 as in the parent's grid. The
flow's power grid step does not check connectivity, so both grids were run
through the floorplan of a ``tol_ram_1r1w`` of 256 words of 64 bits (two
``fakeregfile_128x64``) with ``check_power_grid`` on VDD and VSS afterwards.
With the platform's block grid both macros were unconnected (``PSM-0039``)
and the check failed (``PSM-0069``), while the flow itself ended without
error. With ``pdn_block_rams.tcl`` every shape of both nets was connected
(``PSM-0040``). The layout of ``tol_window_store`` below passed the flow's
power grid step with it, which does not check connectivity.

A block routes on M2 to M5 only (``MAX_ROUTING_LAYER``). The abstract of a
routed block obstructs every layer that its routes use, and the parent's
grid has to cross the block on M6 to reach its power pins on M5. A
``tol_cnp_row`` laid out on M2 to M7 passed (section 9.1), but ``tol_cnp``
then stopped at its power grid (``PDN-0006``, VDD on M5 blocked by
obstructions on M6 and M7 at the first row). ``tol_gkp_llr_lane`` passed on
M2 to M5. ``tol_window_store``, with its 101 RAM macros, left 34 % of its
placement tiles overflowed on M2 to M5, and its global routing had not
cleared the congestion after 11 extra iterations (about 40 minutes), when
the run was stopped. That was its first attempt. The second ran with the
core sized for 25 % utilization and a 4 um macro halo (115,259 um2 of core),
and its global routing overflow rose from 47,945 in 17,444 congested cells
at the fifth extra iteration to 51,393 in 19,906 at the tenth, so it was
stopped. Every congested cell had no capacity left in its direction. The
macro placer spread the 96 ``fakeregfile_128x64`` over the whole core in
rows and columns with 8 um channels, and as the macros block M1 to M4 and
leave only the vertical M5 above them, every horizontal route has to pass
through a channel. The store is listed as a miss. A third attempt would
need a placement that keeps the macros in columns beside a standard cell
region, or a block grid that lets the store route on M6 and M7.
``tol_gkp_llr``'s own logic over its eight
lane blocks got through placement, clock tree and global routing, and its
detailed routing, with 3,317 violations after the first pass, had not
finished when the run was stopped. ``tol_cnp_row`` has not been
laid out again on M2 to M5, so ``tol_cnp`` has still no layout.

The full layout of ``tol_cnp`` has not run. A trial took the abstract of a
``tol_cnp_row`` floorplan (``ABSTRACT_SOURCE=2_floorplan``) and ran the flow
of ``tol_cnp`` through synthesis and floorplan, which includes the first
timing and the power grid. The following table gives its figures.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Trial
   * - Cells after synthesis
     - 8,815, with 56 ``fakeregfile_32x46`` and 32 ``tol_cnp_row`` blocks
   * - Row block
     - 100.572 um x 100.572 um
   * - Die, utilization
     - 913.6 um x 913.6 um, 40 %
   * - Setup WNS at WC, first timing at floorplan
     - -903.4 ps, -294.8 ps after the floorplan's gate sizing, 113
       endpoints
   * - Hold WNS, first timing at floorplan
     - +25.9 ps
   * - Macro placement
     - 18.7 min on the loaded machine
   * - Power grid
     - complete, in a second run with the macro placement of the first

The worst setup path runs from ``i_rst_n``, which drives 91 pins with no
buffer tree before placement, through the gate that drives the write enables
of the 56 result FIFO macros (``u_results``). The flow builds buffer trees
only at placement, so this slack does not predict the layout. ``make
synth``, whose repair step builds them, gives ``tol_cnp``'s own logic
+1,383.1 ps. The floorplan abstract has no pin shapes, because the row's
pins are placed in its placement step, so the trial tried the block outline,
its timing model and the power grid but not the pin access.

9.2 Gate level
--------------

``make gate`` synthesizes ``tol_top`` at the lint size with the flow
(``TOL_UNIT=tol_top``) and simulates its netlist (``1_2_yosys.v``) in Icarus
with the ASAP7 RVT cell models, ``empty.v`` and the project's models of the
RAM macros, every flop starting at X. The testbench ``dv/tb/tb_gate.sv``
reads the host scripts and writes the port log of ``tb_top``, so
``dv/tb/gate_run.py`` runs the registers-after-reset plan of ``test_top`` on
the netlist and replays the log on the model at the lint size. The plan reads
every register after reset, writes and reads back registers over AXI4-Lite
with strobes and error responses, raises and clears the interrupt from beats
dropped without a stream, and exercises the table port responses and CRC.

From the first cycle out of reset the testbench requires every control
output (stream ready and valid, ``o_m_tlast``, the AXI4-Lite and AXI4 ready,
valid, response and last outputs, ``o_irq``) to be known in every cycle, and
data and IDs to be known while their valid is asserted. No transfer may be
offered in reset.

The following table gives the result of ``make gate`` on the design as
committed, post-processing included. An earlier run failed because
``o_axi_rresp`` came from the unreset data of the table read FIFO in
``tol_csr_table`` while RVALID was low, and the response is now driven OKAY
then.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Result
   * - Netlist
     - 753,250 cells (100,292 flops), 8 ``fakeregfile_32x46`` and 8
       ``fakeregfile_64x64`` macros
   * - Simulated cycles, compile and run time
     - 330 cycles, 58 s and 102 s
   * - Comparison with the model
     - 81 register reads, 11 register writes, 9 table writes and 2 table
       reads, no mismatch
   * - Control outputs unknown after reset
     - none in the 321 cycles after reset

10 Synthesis and timing
=======================

10.1 Method
-----------

``make synth`` synthesizes the full-size design (N 1,152, M 576, W 12, 32
check processors per engine) with Yosys and the ASAP7 RVT cells of the
OpenROAD flow, and times it with OpenSTA at the slow (SS) and fast (FF)
corners against ``syn/tol_top.sdc`` (2,604 ps, no timing exceptions). The
design is too large to synthesize flat, so it is built bottom-up from the
units of the following table. Each unit is synthesized once, flattened inside,
with the units below it read as black boxes.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Units read as black boxes
   * - ``tol_cnp``
     - ``tol_cnp_row``
   * - ``tol_msgmem_bank``
     - ``tol_msgmem_read_mux``, ``tol_msgmem_write_mux``,
       ``tol_msgmem_return_mux``
   * - ``tol_msgmem``
     - ``tol_msgmem_arb``, ``tol_msgmem_bank``
   * - ``tol_bp_engine``
     - ``tol_cnp``, ``tol_vnp``, ``tol_msgmem``, ``tol_graph``,
       ``tol_iterctl``, ``tol_decimate``, ``tol_osd``
   * - ``tol_top``
     - ``tol_csr``, ``tol_ingest``, ``tol_gkp_llr``, ``tol_window``,
       ``tol_bp_engine``, ``tol_commit``

``tol_cnp_row``, ``tol_vnp``, ``tol_msgmem_arb``, the three crossbar muxes of
``tol_msgmem_bank``, ``tol_graph``, ``tol_iterctl``, ``tol_decimate``,
``tol_osd``, ``tol_csr``, ``tol_ingest``, ``tol_gkp_llr``, ``tol_window`` and
``tol_commit`` contain no other unit. Each output of the posterior-bank
crossbars is one instance of a crossbar mux (read address of a bank, written
address and word of a bank, returned word of a lane), so each of the three is
synthesized once and placed 64 times in each engine. They are three modules
rather than one mux of two widths, because Yosys reads a black box with the
ports of its first instance and resizes the ports of the others.
The parameters of every unit are read top-down from the elaborated parents,
and a unit is synthesized once for each distinct set of declared parameters
among its instances. The two engines differ in ``TYPE``, so ``tol_bp_engine``,
``tol_graph`` and ``tol_msgmem`` are built twice, with the value in the
module name (``tol_graph_TYPE1``). After synthesis every black-box instance
is matched to its copy, and the flow fails if an instance carries any
parameter, derived ones included, that differs from that copy. The instance
is then renamed to its copy and its parameters are dropped, so every
module is defined exactly once.

Synthesis uses the platform's ABC area script and maps adders without
full-adder extraction, as the layout flow does. RAM arrays above 4,096 bits
are platform macros behind the RAM wrappers. They are timed with their
Liberty views, which the platform gives at the typical corner only, so those
views stand for both corners.

``syn/synth.py OUTDIR UNIT...`` synthesizes only the units named and the
units directly above them again, and takes the netlists, array shapes and
timing models of the others from an earlier run in the same folder. A
parent is synthesized again because its netlist keeps the parameters of its
black boxes, derived ones included, as they were elaborated at its own
synthesis, so a unit whose local parameters moved to a submodule would no
longer match it. The units named and every unit above them get new models,
so ``tol_top`` is always timed again over the models.

10.2 Repair step
----------------

Yosys and ABC build no buffer trees, so a synthesized net can drive hundreds
of macro pins from one gate. Before timing, OpenROAD repairs each unit's
netlist without placement. It links the netlist with the platform's
technology, cell and macro LEFs, reads the SDC, puts one ``BUFx2`` on every
port (``buffer_ports``), then runs ``repair_design -pre_placement`` (slew and
capacitance) and ``repair_timing -hold``. Without ``-pre_placement``,
``repair_design`` only resizes gates on an unplaced netlist and inserts no
buffer, which left one gate of ``tol_commit`` on 288 macro address pins. The
units below are linked through generated LEF and Liberty views that hold only
their pins, each input with the capacitance of its port buffer.

No wire is modelled at this stage. Every net has pin capacitance only, so
the slacks are those of an ideal layout with ideal clocks, and the layout flow
(section 9.1) must still repair the wires it places. Each unit is also
timed alone, with the SDC's port budgets at its own ports, by OpenROAD before
repair and by OpenSTA after it. ``build/synth/summary.txt`` gives both
results per unit and the worst paths.

10.3 Timing over unit models
----------------------------

The whole design is timed bottom-up on timing models rather than on one
stitched netlist, which took 8.2 GB in OpenSTA for one engine alone. Each
repaired unit is read by OpenSTA with the cell and macro libraries of both
corners and the models of the units below it, and ``write_timing_model``
gives its model at SS and at FF (``syn/model.tcl``). A model holds a setup
and a hold check on the clock pin for every input that reaches a flop or a
macro, a clock-to-output arc over the output load for every output driven by
one, and a combinational arc for every input-to-output path. Macros count as
registers, with the checks and clock-to-output arcs of their Liberty views.
The model is written with the SDC read under ``tol_model_ports``, which gives
the inputs a 10 ps edge instead of the driving cell, because the parent
times the driver into the model's pins on its own net. The clock is ideal in
the model, as in the rest of ``make synth``.

Every unit with units below it (``tol_cnp``, ``tol_msgmem_bank``,
``tol_msgmem``, ``tol_bp_engine``, ``tol_top``) is then timed over their
models at SS for setup and FF for hold (``sta_models``). A path between two
units is timed at the level of their nearest common parent, where both are
models and the path runs through the parent's own netlist. In ``tol_top``
these are the paths between the top-level units and through the top's own
logic. The port-to-port arcs of every model are listed in the summary by
bus. In a unit with units below it each arc is traced once, from its input
bit to its output bit, and listed with the units it passes, and the ones that
pass two units or more are listed apart.

The summary also lists every RAM wrapper instance of each unit with the bits
of its array beside the bits of the macros under it, read from the
elaborated instance parameters and the macro instances of the repaired
netlist, and names the arrays that use less than half of their macro bits.

10.4 Pass criteria
------------------

``make synth`` fails on any of the following, after it has written the
table:

1. a failed or timed-out step, or a missing or unparsed report,
2. a black-box instance whose parameters differ from its synthesized copy,
   or whose ports Yosys resized to those of another instance,
3. an array above 4,096 bits left as a memory,
4. a combinational loop,
5. negative setup slack at the slow corner or negative hold slack at the fast
   corner after repair, in any unit timed alone or over the models of the
   units below it,
6. a missing model or model report of any unit, or a macro outside a RAM
   wrapper.

10.5 Results
------------

The figures of every unit are given in the Synthesis section of the README,
each with the commit of ``rtl/`` it was measured on. Every unit timed alone
and every unit over the models of its units has no negative slack.
``tol_top`` over the models of all its units, the timing of the whole design
at full size, has +271.2 ps of setup slack at SS and +67.0 ps of hold slack
at FF, each engine over its units +280.9 ps and +41.2 ps, and ``tol_msgmem``
over its units +406.9 ps and +28.1 ps. No combinational path from an input
to an output passes two units or more. A per-unit run that kept the
netlists of ``tol_bp_engine`` and ``tol_top`` from an earlier commit stopped
on the check of black-box parameters (section 10.1), so the parents of the
units named are now synthesized again as well.
