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
       conflict-forcing table, permuted check order, cycle counts
     - ``make test``
   * - ``test_csr_unit``
     - register map, access types, counters, interrupt, AXI4 table port
       responses, CRC, swap refusals
     - ``make test``
   * - ``test_top``
     - end-to-end records against the model with backpressure, faults,
       swaps, drain, flush and reset in mid-traffic, latency on every window
     - ``make test``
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
