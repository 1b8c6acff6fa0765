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
   * - proofs
     - FIFO order, no loss and no duplicate; arbiter grants, exclusive banks,
       every lane served once per slot, bounded waits (``formal/README.md``)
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
     - ``test_engine``
   * - window stopped by the budget, zero-iteration window
     - ``test_top``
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

``make model`` runs both Murphi models with rumur and takes about five
minutes on eight cores. Besides the models as specified, it runs each earlier
draft rule once and requires the counterexample that rule produced, so the
models are shown to fail where they should.

The round-tag model uses 3-bit tags, two beats per round, three ring slots,
W 2 and C 1, a bucket of two tokens and an idle timeout of three. It leaves
out slot indices, the item FIFO delay, counters, malformed beats and noise
swaps. Its ghost checks of true rounds cover runs with at most one fault. It
found four faults in the first draft of the rules: a first beat with a wrong
tag shifting every later round, a corrupted last beat entering the next round,
a resynchronization without erased rounds, and a restart landing in the late
window. Each is now a rule of section 4.3 and a directed test in
``test_model`` and ``test_frontend_unit``.

The posterior model uses one check processor, two lanes, six layers of two or
three slots, latencies of one to four cycles and at most two subsets per slot.
It leaves out data values, the flooding schedule, epochs, window starts and
restarts. It found that the idle cycle of an odd iteration must come before
the iteration's last slot, and that a pair must be writable in the cycle its
last word arrives.

6 Coverage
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
figure is given here. ``dv/coverage/README.md`` lists the partial figures
measured so far.

7 Continuous integration
========================

``.ci/run`` installs the Python packages and then runs the test command
``make lint elab formal test coverage mutants TOL_COVERAGE=1``, one target at
a time, and fails on the first target that fails. The suite runs once, with
coverage builds, so a failing test fails ``make test`` and CI stops there.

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

The following table gives the time of each target, measured one target at a
time on the eight-core machine while it was shared with other work (load
average 25 to 30). None of these figures comes from a full CI run, and no
full CI run has been timed since builds are shared.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Target
     - Time
     - Conditions
   * - ``lint``
     - 296 s
     - two Verilator and two slang runs
   * - ``elab``
     - 21 s
     - Yosys with slang
   * - ``formal``
     - 243 s
     - ``FORMAL_JOBS=2``
   * - ``test``
     - not measured
     - with ``TOL_COVERAGE=1`` the coverage build of ``tb_engine`` had
       compiled 10 of its 105 C++ files after 30 minutes and was stopped.
       The seven files that build neither ``tb_engine`` nor ``tb_top`` ran
       their 220 tests in 269 s, two at a time, partly on earlier builds.
   * - ``coverage``
     - not measured
     - needs a complete ``test`` run
   * - ``mutants``
     - 1,459 s for 22 rows
     - the 22 rows of units other than the engine control, three at a time
       (``run_mutants.py --jobs 3`` with those units named), 21 killed and
       one waived. The eight rows whose test builds ``tb_engine`` were not run.

The following targets run outside CI because of their length: ``make
quality`` (section 2), ``make soak``, which runs the 2,000-round throughput
test of ``test_top`` with ``TOL_LONG=1``, ``make model`` and ``make synth``.
