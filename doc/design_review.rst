=================================
Toliman-BP design review findings
=================================

1 Method
========

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on one state, full queues, errors and resets
in mid-operation, and the cycle budgets. A second pass over the plan and the
requirements added the R2 rows. Each row gives the failing case, its
severity, the fix now in the specification or the architecture, and the test
or run that covers it. A row whose test does not exist yet says so.

2 Findings
==========

The following table lists every finding.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A message memory of one-port halves split by address parity collides
       for 30 cycles when the read-to-write distance is even, after an odd
       hold, or with an odd slot count per iteration.
     - high
     - One-port RAM at twice the word width, pair reads and pair writes on
       alternate cycles, two-word read-ahead and write buffers.
     - ``test_msgmem`` (odd and even holds, odd slot counts), RAM port
       assertion, posterior Murphi model
   * - DR-02
     - One-port posterior banks need two cycles per slot, so 24 iterations
       take 7,107 cycles against 4,608.
     - high
     - Posterior banks are one-read one-write memories.
     - ``tol_ram_1r1w`` wrapper assertions, the engine cycle count in
       ``test_engine`` (3,520 cycles for 24 iterations); the macro map of
       ``make synth`` has no result for ``tol_msgmem``, which holds the
       posterior banks
   * - DR-03
     - A slot split into conflict subsets breaks a fixed read-to-write
       latency: writes run ahead of the check processors or two write
       phases overlap on a bank.
     - high
     - Write phase a fixed latency after the read phase ends, replaying the
       logged subsets, Q in a matching delay line, read phases padded to the
       previous length, dependencies tracked by write completion.
     - ``test_msgmem`` conflict tables, ``test_engine`` case
       ``conflict_table``, posterior Murphi model
   * - DR-04
     - The prior loader and the readout hit one bank up to three times per
       cycle (q = 128, j = 0 and j = 24 in bank 0 for the gross code).
     - high
     - Load and readout go through the decoder's crossbars and arbiter in
       physical order.
     - ``test_engine`` and ``test_top`` default-code cases
   * - DR-05
     - Ancilla sample N + j is the physical check, but groups are not
       contiguous, so detectors and measurement banks land on wrong checks.
     - high
     - Physical numbering outside the engine, row table and check map
       translate, detector bit kept in the f(j,t) word.
     - ``test_engine`` case ``permuted_checks``, ``test_top`` gross-code
       cases
   * - DR-06
     - Flooding paired each unsatisfied count with the wrong state and saw
       false sign changes in partial sums, so wrong states were committed
       or windows never converged.
     - high
     - The count of iteration i belongs to state i-1, signs compared between
       whole copies, best signs copied at the next first write.
     - ``test_model`` flooding cases, ``test_engine`` flooding cases
   * - DR-07
     - One corrupted tag (5000 to 9096) drops 4,096 rounds, and a counter
       restart never resynchronizes.
     - high
     - A far tag is dropped unless CONFIRM consecutive rounds confirm it.
     - ``test_model`` and ``test_frontend_unit`` restart cases,
       ``test_top`` case ``front_tag_restart``, round-tag Murphi model
   * - DR-08
     - A drain built a final window longer than W (13 rounds at W 12, C 1
       with backlog).
     - high
     - Ordinary windows slide until at most W rounds remain, then one final
       window commits them all.
     - ``test_model`` drain at W 12, C 1, ``test_frontend_unit`` drain,
       ``test_top`` case ``drain_backlog`` (a listed known issue),
       round-tag Murphi model
   * - DR-09
     - The governor looked only at the current deadline, so a queued window
       with the same deadline left about 80 cycles late.
     - high
     - An iteration starts only if every queued window still fits after it.
     - ``test_top`` latency check on every window, ``test_engine`` case
       ``budget_limited``
   * - DR-10
     - Dependent layers 8 layers apart wait on every layer with a 40-cycle
       read-to-write latency.
     - medium
     - The compiler keeps dependent layers ceil((L + S)/S) apart, 11 for the
       gross code.
     - ``test_tables`` layer distance, ``test_engine`` stall count (0 for
       the default table)
   * - DR-11
     - After a swap a round that straddles it reads the old noise copy while
       the host rewrites it.
     - medium
     - The swap completes only when the last old-noise round has closed,
       shadow writes get SLVERR until then.
     - ``test_top`` case ``swap_mid_window`` (a listed known issue)
   * - DR-12
     - A size-changing swap allowed only while flushed races the digitizer,
       because the next beat ended the flush.
     - medium
     - While FLUSH is set every beat is dropped and counted.
     - ``test_top`` case ``flush_size_change``
   * - R2-1
     - Layered: v goes +2, -2 (check A), +2 (check B), every check is seen
       satisfied and the end copies agree, so the window is called
       converged although B is violated by the final state.
     - high
     - Any hard-decision change at any update of the iteration blocks
       convergence (interface section 6.3).
     - ``test_model`` layered convergence case, ``test_engine`` layered
       cases
   * - R2-2
     - The final drain window inherits an expired deadline and commits the
       priors without decoding.
     - medium
     - The final window's deadline counts from the later of the drain
       request and the previous record (interface section 5.3).
     - ``test_top`` case ``drain_late``
   * - R2-3
     - One tag bit flip within the gap limit closes round 96 early, erases
       97 to 99 and fills round 100 with samples of round 96.
     - high
     - A beat with a new tag is held until the next beat confirms it
       (interface section 4.3).
     - ``test_model`` and ``test_frontend_unit`` held-beat cases,
       ``test_top`` case ``front_corrupt_tag``, round-tag Murphi model
   * - R2-4
     - A layered count of 0 from an iteration that flipped a decision is
       credited, so a false state wins the tie against a converged one.
     - high
     - Such a count is not credited, and a converged state is always best.
     - ``test_model`` credit case
   * - R2-5
     - A tag that advances on every beat opens a round per beat, queues 100
       windows and breaks the latency bound.
     - high
     - Hold and confirm, and a round-token bucket that bounds round creation.
     - ``test_model`` fast-tag case, ``test_top`` case
       ``front_tag_rapid_jump``, round-tag Murphi model
   * - R2-6
     - An iteration with an odd slot count needs one more one-port cycle
       than it has, so a message write is lost within a few iterations.
     - high
     - One idle cycle in every iteration with an odd slot count, included in
       the iteration length.
     - ``test_msgmem`` odd slot counts, ``test_engine`` case ``odd_slots``,
       posterior Murphi model
