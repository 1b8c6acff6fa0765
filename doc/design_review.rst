=================================
Toliman-BP design review findings
=================================

1 Method
========

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on one state, full queues, errors and resets
in mid-operation, and the cycle budgets. A second pass over the plan and the
requirements added the R2 rows, and rows DR-13 to DR-17 cover
post-processing. The C rows are faults of the built design
found while closing it, by tests, synthesis and the gate-level run. Each row
gives the failing case, its severity, the fix now in the specification, the
architecture or the RTL, and the test or run that covers it. Tests are named
as pytest node IDs under ``dv/tests``. A row without a test says why.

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
     - ``test_msgmem.py::test_msgmem[conflict_even]``, ``[conflict_odd]``,
       ``[stalls_holds]``, ``test_msgmem_small[small_odd]``, the pair and
       lost-write assertions of ``tol_msgmem_msg``, ``tol_posterior_pipe.m``
       (``make model``)
   * - DR-02
     - One-port posterior banks need two cycles per slot, so 24 iterations
       take 7,107 cycles against 4,608.
     - high
     - Posterior banks are one-read one-write memories.
     - ``test_ram.py::test_ram_wrappers``, the iteration length and stall
       check of every default-table case of ``test_engine.py::test_engine``
       (144-cycle iterations, no stall, 3,520 cycles for 24 iterations in its
       report). ``make synth`` times ``tol_msgmem``, which holds the posterior
       banks, at +538 ps at SS after repair
   * - DR-03
     - A slot split into conflict subsets breaks a fixed read-to-write
       latency: writes run ahead of the check processors or two write
       phases overlap on a bank.
     - high
     - Write phase a fixed latency after the read phase ends, replaying the
       logged subsets, Q in a matching delay line, read phases padded to the
       previous length, dependencies tracked by write completion.
     - ``test_msgmem.py::test_msgmem[conflict_even]``, ``[conflict_odd]``,
       ``[heavy]``, ``test_engine.py::test_engine[conflict_table]``,
       ``tol_posterior_pipe.m``
   * - DR-04
     - The prior loader and the readout hit one bank up to three times per
       cycle (q = 128, j = 0 and j = 24 in bank 0 for the gross code).
     - high
     - Load and readout go through the decoder's crossbars and arbiter in
       physical order.
     - ``test_engine.py::test_engine[layered_ms_s15]`` (read-back),
       ``test_top.py::test_nominal_layered``
   * - DR-05
     - Ancilla sample N + j is the physical check, but groups are not
       contiguous, so detectors and measurement banks land on wrong checks.
     - high
     - Physical numbering outside the engine, row table and check map
       translate, detector bit kept in the f(j,t) word.
     - ``test_engine.py::test_engine[permuted_checks]``,
       ``test_top.py::test_nominal_layered``
   * - DR-06
     - Flooding paired each unsatisfied count with the wrong state and saw
       false sign changes in partial sums, so wrong states were committed
       or windows never converged.
     - high
     - The count of iteration i belongs to state i-1, signs compared between
       whole copies, best signs copied at the next first write.
     - ``test_model.py::test_flooding_credits_state_before_iteration``,
       ``test_engine.py::test_engine[flooding_ms_s15]``, ``[flooding_ms_s20]``,
       ``[flooding_ms_s35]``
   * - DR-07
     - One corrupted tag (5000 to 9096) drops 4,096 rounds, and a counter
       restart never resynchronizes.
     - high
     - A far tag is dropped unless CONFIRM consecutive rounds confirm it.
     - ``test_model.py::test_counter_restart_resyncs_after_confirm``,
       ``test_frontend_unit.py::test_ingest_restart_keeps_time_base``,
       ``test_top.py::test_front_end[tag_restart]``, ``tol_round_tag.m``
   * - DR-08
     - A drain built a final window longer than W (13 rounds at W 12, C 1
       with backlog).
     - high
     - Ordinary windows slide until at most W rounds remain, then one final
       window commits them all.
     - ``test_model.py::test_drain_with_backlog_commits_every_round_once``,
       ``test_frontend_unit.py::test_window_drain``,
       ``test_top.py::test_drain_with_backlog``, ``tol_round_tag.m``
   * - DR-09
     - The governor looked only at the current deadline, so a queued window
       with the same deadline left about 80 cycles late.
     - high
     - An iteration starts only if every queued window still fits after it.
     - ``test_top_modes.py::test_governor_queued``, the latency check on
       every window of ``test_top.py``,
       ``test_engine.py::test_engine[budget_limited]``
   * - DR-10
     - Dependent layers 8 layers apart wait on every layer with a 40-cycle
       read-to-write latency.
     - medium
     - The compiler keeps dependent layers ceil((40 + 2S)/S) apart for S
       slots per layer, 12 for the default table (interface section 9.6).
     - ``test_tables.py::test_gross_layer_distance`` (distance 12 at W 12,
       no stall), the stall check of ``test_engine.py`` (0 for the default
       table)
   * - DR-11
     - After a swap a round that straddles it reads the old noise copy while
       the host rewrites it.
     - medium
     - The swap completes only when the last old-noise round has closed,
       shadow writes get SLVERR until then.
     - ``test_model.py::test_swap_mid_round_keeps_old_noise_copy``,
       ``test_frontend_unit.py::test_ingest_drain_and_noise_swap``,
       ``test_top.py::test_swap_mid_window``
   * - DR-12
     - A size-changing swap allowed only while flushed races the digitizer,
       because the next beat ended the flush.
     - medium
     - While FLUSH is set every beat is dropped and counted.
     - ``test_top.py::test_flush_and_size_change``
   * - DR-13
     - The post-processing cost left out the check-list build. With column
       weight 8, 64 data variables give 512 check numbers at one per cycle,
       so a run takes about 900 cycles against 550 and delays every queued
       window, and a cost raised to cover it cuts every default window to 22
       iterations. A weight-8 refusal also broke release 1.0 codes with OSD
       off.
     - high
     - One column-table word holds every check of a column, and the check
       list takes all of them in one cycle. C_osd (494 cycles, the step
       bound of interface section 6.7) covers seed collection and the
       check-list build and does not depend on the table. A column weight above 8 is refused only with OSD set
       (interface sections 6.7 and 9.5).
     - ``test_osd.py::test_full_size_cost``, ``test_weight8_columns``,
       ``test_limits`` and the tol_osd assertion that no run exceeds
       L_osd, ``test_model.py::test_osd_column_weight_refusal``.
       ``test_top_osd.py::test_limits``, ``test_weight8``,
       ``test_worst_case`` and ``test_colw9`` at the top level (the
       gross-paired cases of the first two are known issues)
   * - DR-14
     - Reliability was taken from the newest posterior while the decision
       came from an older best state. Flooding, stop after iteration 24:
       variable a is +0.5 in state 23 and -18 in state 24, b is -20 then
       +0.25, so the doubtful a was kept and the confident b flipped.
     - medium
     - Reliability is the magnitude of the value that supplied the
       decision, or for an older best bit the newest magnitude when its
       sign agrees and 0 when it does not, in the design and both models
       (interface section 6.7).
     - ``test_model.py::test_osd_reliability_of_older_best_state``,
       ``test_osd_source_of_decode``, ``test_top_osd.py::test_schedules``
       (older best states in the flooding run) and ``test_restarts``
   * - DR-15
     - One system for the whole window let residuals of uncommitted rounds
       cancel a committed fix. W 12, C 6: a solvable data error in round 2
       (22 variables) beside two single errors in round 10 (44 variables)
       exceeds OSD_VARS, so round 2's error was committed. A time-like chain
       in rounds 8 to 11 made the system inconsistent the same way.
     - medium
     - Seeds and cluster checks come only from rounds 0 to R-1 (R = C, or
       the length of a drain's final window), and later unsatisfied checks
       never make OSD fail.
     - ``test_osd.py::test_first_and_last_round``,
       ``test_model.py::test_osd_windows_satisfy_committed_detectors``,
       ``test_top_osd.py::test_residuals``
   * - DR-16
     - Flipping the sign of a value does nothing to 0. Every data posterior
       of an erased round stays +0, so a fix there left detectors odd while
       the record said OSD-corrected, and toggling the sign bit wrote
       -128.0.
     - medium
     - The sweep writes the readout sign into every word's best-decision
       bit, the readout then takes that bit, and OSD toggles only the bit.
     - ``test_model.py::test_osd_windows_satisfy_committed_detectors``,
       ``test_top_osd.py::test_erased`` (layered and zero-iteration)
   * - DR-17
     - The cluster rule used W, so a drain's final window of 8 rounds added
       check (j,8), which does not exist, and blocked the flip of f(j,7).
     - low
     - The rule uses the decoded window's own length and commit depth
       (L and R).
     - ``test_osd.py::test_first_and_last_round`` (seed in round R-1),
       ``test_top_osd.py::test_drain_last_round``
   * - R2-1
     - Layered: v goes +2, -2 (check A), +2 (check B), every check is seen
       satisfied and the end copies agree, so the window is called
       converged although B is violated by the final state.
     - high
     - Any hard-decision change at any update of the iteration blocks
       convergence (interface section 6.3).
     - ``test_model.py::test_layered_zero_count_with_change_neither_converges_nor_credits``,
       ``test_engine.py::test_engine[layered_ms_s20]`` and the other layered
       cases
   * - R2-2
     - The final drain window inherits an expired deadline and commits the
       priors without decoding.
     - medium
     - The final window's deadline counts from the later of the drain
       request and the previous record (interface section 5.3).
     - ``test_top.py::test_late_drain``
   * - R2-3
     - One tag bit flip within the gap limit closes round 96 early, erases
       97 to 99 and fills round 100 with samples of round 96.
     - high
     - A beat with a new tag is held until the next beat confirms it
       (interface section 4.3).
     - ``test_model.py::test_single_corrupt_tag_costs_no_round``,
       ``test_model.py::test_corrupt_last_beat_stays_out_of_next_round``,
       ``test_frontend_unit.py::test_ingest_held_beat_position``,
       ``test_top.py::test_front_end[corrupt_tag]``, ``tol_round_tag.m``
   * - R2-4
     - A layered count of 0 from an iteration that flipped a decision is
       credited, so a false state wins the tie against a converged one.
     - high
     - Such a count is not credited, and a converged state is always best.
     - ``test_model.py::test_layered_zero_count_with_change_neither_converges_nor_credits``
   * - R2-5
     - A tag that advances on every beat opens a round per beat, queues 100
       windows and breaks the latency bound.
     - high
     - Hold and confirm, and a round-token bucket that bounds round creation.
     - ``test_model.py::test_rapid_tags_open_no_round``,
       ``test_model.py::test_token_bucket_limits_round_creation``,
       ``test_top.py::test_front_end[tag_rapid_jump]``, ``tol_round_tag.m``
   * - R2-6
     - An iteration with an odd slot count needs one more one-port cycle
       than it has, so a message write is lost within a few iterations.
     - high
     - One idle cycle in every iteration with an odd slot count, included in
       the iteration length.
     - ``test_msgmem.py::test_msgmem[conflict_odd]``,
       ``test_msgmem_small[small_odd]``,
       ``test_engine.py::test_engine[odd_slots]``, ``tol_posterior_pipe.m``
   * - C-01
     - Draining the running iteration before a restart takes up to one
       iteration, one write phase and the settle, against the 64 cycles the
       budget reserved, so a restart near the deadline ends after it.
     - high
     - A restart is made only if 2 I + P + SETTLE still fit, with I and P
       measured (interface section 6.6), and ``tol_iterctl`` asserts the
       drain time.
     - ``test_budget.py::test_restart_at_budget_edge``,
       ``test_top_modes.py::test_restarts``, ``test_worst_case[0]``, the
       budget proof (``make formal``)
   * - C-02
     - A resynchronization after attempts refused by the token bucket
       inserted CONFIRM - 1 erased rounds, so the time base ended one round
       short per refused attempt.
     - high
     - The candidate count keeps growing and count - 1 erased rounds are
       inserted (interface section 4.3).
     - ``test_frontend_unit.py::test_ingest_resync_after_refused_attempts``,
       ``test_top_resync.py::test_refused_resync_keeps_numbering``,
       ``test_model.py::test_resync_waits_for_confirm_tokens``
   * - C-03
     - Advances refused by the token bucket until the tags drift past GAP
       are followed by a resynchronization that fills only the candidate
       rounds, so the rounds between are missing from the numbering.
     - medium
     - None yet, listed in the known issues.
     - none, no test drives a refused advance that long
   * - C-04
     - If BACKLOG or a newly queued window lowers the budget limit during a
       restart's drain, the design refuses the new run's first iteration,
       which the model always runs.
     - medium
     - The design follows section 6.6. The model now asks the budget before
       the first iteration of a restarted run too, and the restart counts.
     - ``test_top_budget.py``, ``test_model.py::test_restart_with_first_iteration_refused``
   * - C-05
     - A host read of the noise copy in use waited as long as beats kept
       reading it, which is unbounded at one beat per cycle.
     - medium
     - The read waits at most ceil((N_MAX + M_MAX)/8) cycles, then one beat
       is held for a cycle (interface section 9.3).
     - ``test_noise_read.py::test_single_read_wait``,
       ``test_one_type_stream_wait``, ``test_one_type_read_burst``,
       ``test_delay_full``
   * - C-06
     - ``tol_commit`` kept its masks as sixteen byte lanes on 288 macros, and
       one gate drove up to 288 macro address pins (-14,651 ps in
       ``tol_commit``, -5,213 ps in ``tol_window``).
     - high
     - 64-bit mask words on 36 macros with registered RAM pins, and
       registered ring writes in ``tol_window``. Partial-strobe mask writes
       take three cycles (known issues).
     - ``test_csr_unit.py::test_commit_mask_strobes``, ``make synth``
       (``tol_commit`` +697 ps, ``tol_window`` +512 ps)
   * - C-07
     - A flop that drives a macro data pin directly misses the macro's 50 ps
       hold time by 2.3 ps at the fast corner (``tol_ingest``).
     - medium
     - Hold repair in the synthesis flow, and the layout flow repairs hold
       again.
     - ``make synth`` (``tol_ingest`` hold +11.4 ps after repair)
   * - C-08
     - The register-file macros give an undefined output after a cycle
       without a read, so a read word held over an idle cycle was lost.
     - high
     - ``tol_ram_1r1w`` and ``tol_ram_1p`` keep the last word read in a hold
       register, which costs one word of flops and a multiplexer per RAM.
     - ``test_ram.py::test_ram_wrappers`` (reads held over idle cycles)
   * - C-09
     - The saturation branches of ``tol_gkp_llr`` cannot be reached,
       because Cq is clamped to at most 17872 and the largest LLR stays below
       127.75.
     - low
     - None. The branches stay, because saturation with the correct sign is
       required, and their cover points are replaced.
     - ``test_gkp_llr.py::test_llr_largest_magnitude``
   * - C-10
     - A flooding iteration waits for the previous iteration's count, so it
       takes 165 cycles on the default table instead of 144.
     - low
     - None. The latency bound is still met (4,218 cycles at most).
     - ``test_top_modes.py::test_sum_product[flooding]``,
       ``test_engine.py::test_engine[flooding_ms_s20]``
   * - C-11
     - The operation FIFO of ``tol_msgmem`` (3 x 1,732 bits) was a flop
       array above 4,096 bits, and the damping weights and the shadow slot
       sum were long paths (``tol_vnp`` +54 ps, ``tol_graph`` a chain of
       G_MAX adders).
     - medium
     - A two-entry operation FIFO that counts a pop as room, registered
       damping weights and a tree slot sum.
     - ``test_msgmem.py::test_msgmem`` (load rate), ``test_engine.py``,
       ``make synth`` (``tol_vnp`` +307 ps, ``tol_graph`` +250 ps)
   * - C-12
     - The bank crossbars of ``tol_msgmem`` are one flat block, and ABC ran
       out of memory on it (12.3 GB), so ``tol_msgmem``, ``tol_bp_engine``
       and the stitched ``tol_top`` have no timing.
     - high
     - One registered mux module per crossbar output (read address of a
       bank, write of a bank, returned word of a lane), each synthesized once.
       ``tol_msgmem`` now meets 2,604 ps with +538 ps. The stitched
       ``tol_top`` is still not timed (known issues).
     - ``make synth``, ``test_msgmem.py``
   * - C-13
     - With 50 % output backpressure the worst-case run reached 4,590 cycles
       at the ports and LATENCY_MAX 4,610, above 4,608.
     - low
     - None. The bound is specified with the output ready (interface
       section 12).
     - ``test_top_modes.py::test_worst_case[50]`` (reported, not held to
       the bound)
   * - C-14
     - The AXI4 RRESP output was unknown while RVALID was low after reset,
       because the read FIFO data is not reset.
     - low
     - RRESP reads OKAY while RVALID is low.
     - ``make gate``
   * - C-15
     - The drain split was given only in internal events, so a testbench
       could not decide from the ports whether a drain gives a final or an
       ordinary window.
     - medium
     - Port-cycle figures for the split (interface section 5.3).
     - ``test_top.py::test_drain_split_edges``
   * - C-16
     - In flooding mode, when the best state is the priors' state of an
       earlier run and the restart fix reaches the decimated word before the
       best state is copied, that word is committed with the sign of its
       fixed prior.
     - high
     - ``tol_iterctl`` flags a fix that precedes the copy of a priors best
       state, the fix write of ``tol_msgmem`` stores the old prior sign as
       the word's best bit, and the copy in ``tol_vnp`` passes over that word.
       The general cure, a restart drain that first runs one iteration to
       copy the priors, was tried and not kept. Its drain took 217 cycles
       from the decision to the first begin of the new run in this test,
       against I + P + SETTLE = 144 + 44 + 26 = 214 (section 6.6 of the
       specification), because the copy iteration begins two cycles after
       the decision and issues for a whole iteration, where the iteration in
       flight began before it. SETTLE would have to grow to at least 29 cycles in
       the specification, ``tol_pkg`` and the model. A trial with 28 moved
       the restart edges of ``test_budget.py::test_restart_at_budget_edge``,
       whose ``osc`` and ``flooding`` cases then found the last write one
       cycle after D - TAIL + P, and the ``osc`` case is layered, where the
       copy never runs.
     - ``test_cover_engine.py::test_cover_engine[cover_flooding_prior_best]``
   * - C-17
     - The joined netlist of each engine has a combinational path from
       ``i_backlog`` to ``o_tab_ready`` through ``tol_iterctl`` and
       ``tol_graph`` (36 levels, -186.1 ps against the SDC's port budgets).
       The budget check's input test feeds the iteration grant, the grant
       the sequencer's row-table read, and that read the free-port test of
       the table port.
     - medium
     - ``tol_graph_tables`` takes a read, a partial write or a check map
       write into a register at once and borrows the RAM port in a later
       free cycle, so ``o_tab_ready`` comes from flops. A read of the active
       copy still waits only for a free port cycle.
     - A Yosys cone check of ``tol_bp_engine`` at the lint size, by hand,
       ``test_engine.py``, ``test_top_collide.py::test_tables_beside_windows``
       and ``a_one_read_user`` and ``a_merge_shadow`` of
       ``tol_graph_tables``. The engines were not timed again
   * - C-18
     - An iteration admitted exactly at D - TAIL - I accepts its last slot at
       D - TAIL, and the write phase P was measured from the cycle after that
       acceptance, so its last write could land at D - TAIL + P + 1 and the
       restart drain and L_osd were one cycle short.
     - medium
     - P is measured from the cycle in which the last slot is accepted
       (section 6.6 of the specification), and the cycle it now holds leaves
       S of section 6.7, which is 13 cycles.
     - ``test_budget.py::test_iteration_at_budget_edge``,
       ``test_budget.py::test_restart_at_budget_edge``
   * - C-19
     - In ``test_top_random.py::test_random_long[1023]`` window 1 decoded at
       W 4, C 1 while a swap to W 10, C 8 was pending. The design limited it
       after 4 iterations by the two windows of the active geometry queued
       behind it (limit 30,055 against now + I + L_osd = 30,147), but the
       budget check of the records took the queued windows from the windows
       that followed the swap, found none and reported that a fifth
       iteration fitted.
     - low
     - Section 6.6 states that the queued windows are those of the active W
       and C, also while a swap is pending, and the budget check of
       ``topenv`` forms them from the closed rounds with the window's own W
       and C.
     - ``test_top_budget.py::test_queue_with_swap_pending``
   * - C-20
     - A host read of the active row table made after an engine had finished
       its window waited for the next window to start, because the layer
       sequencer kept running after the engine's done and held a row word it
       had read ahead for an iteration that never began. At the end of a
       stream no window follows, so the read and the AXI4 read channel hung
       and the random run of seed 1032 stopped on the cycle watchdog.
     - high
     - ``tol_graph`` stops its sequencer at the engine's done, and
       ``a_rows_free_after_done`` asserts that no row or layer read and no
       held row word follow it until the next window starts.
     - ``test_top.py::test_tables_after_window``,
       ``test_top_random.py::test_row_read_with_rounds_waiting``
   * - C-21
     - A round sent a few cycles after the last round of the window that
       follows a drain's final window of W rounds overflows the ring, as
       section 4.6 of the specification requires, because the W rounds of
       the final window stay until that window has loaded beside its own W.
       The model of the random top-level runs assumed no overflow, so a
       long random seed gave two records with 2 erased rounds against the
       model's 1, and OSD corrected a window whose system without that
       erased round was inconsistent.
     - low
     - ``tb_top`` logs the ring head, and the random runs overflow rounds by
       the ring rule at its cycles. Each head change must fall between the
       close of its window's last round and the window's record, and a
       round decided within four cycles of a change fails as an open
       outcome. The design was not changed.
     - ``test_top_random.py::test_overflow_after_final``
   * - C-22
     - A data variable in no check (a column of H with no 1) is never
       written after its load, and the load wrote 0 into its best-decision
       bit. Every readout from the best bit, after the OSD sweep or when
       the best state is older than the newest posterior (restarts), then
       committed 0 for it where its prior gives 1.
     - high
     - The load writes the prior's sign into the best-decision bit, which
       is the variable's hard decision in every state (sections 6.5 and 6.7
       of the specification). The model already committed the prior's sign.
     - ``test_top_osd.py::test_empty_columns[osd]`` and ``[restarts]``,
       ``test_msgmem.py``
   * - C-23
     - A drain's final window whose deadline starts at the DRAIN write was
       stamped with the cycle after that write, so LATENCY_MAX read one
       cycle below its latency at the ports and its deadline came one cycle
       late.
     - low
     - The drain point is stamped with the cycle in which the CTRL write is
       accepted (interface section 12).
     - ``test_top_random.py::test_random_latency_max[4]``, ``[5]``, ``[7]``
       and the drain stamps of
       ``test_frontend_unit.py::test_ingest_overflow_and_drain``
   * - C-24
     - The model of the random runs held a refused swap until the record of
       the window before it offered its first beat, but the design ends it
       at the end of that window's readout, about 40 cycles earlier in a
       long random run. The model answered SLVERR to the table beats that the host wrote
       once SWAP read clear, then refused the next swap, which the design
       accepted, and kept windows of L 9, C 3 where the design had L 6, C 1.
     - low
     - The design follows section 9.5, whose swap point is not visible at
       the ports. The model performs a pending swap no later than the first
       CTRL read that shows it ended.
     - ``test_top.py::test_tables_after_refused_swap``
   * - C-25
     - The drain split check took W from the configuration at the end of
       the run. In a long random run a drain at W 12 left six rounds for one final
       window and a later swap set W to 6, so the check took that final
       window for a full one and applied the split figures of section 5.3
       to it.
     - low
     - The check takes W from the configuration that each window started
       with. The design was right.
     - ``test_top.py::test_drain_before_window_change``
   * - C-26
     - Two runs of one plan name, from two pytest workers of one clone or
       two sessions, wrote the same output file of ``tb_top`` at once. The
       second run truncated the file under the first simulator, which went
       on writing at its own offset, so the first log held NUL bytes where
       the second had not yet written. Long random seeds then reported a line
       cut short and more records than the model.
     - medium
     - A run holds its run folder (``topenv.run_folder``) from writing its
       script to parsing its log, so a second run of the name waits.
     - ``test_top_random.py::test_one_plan_twice_at_once``
   * - C-27
     - The parser of the ``tb_top`` log went on past a line it could not
       read and took lines with extra fields, so a damaged log was compared
       in part, and a NUL run after the last field passed unseen.
     - medium
     - The parser stops at the first line with a byte outside printable
       ASCII, an unknown tag, a wrong field count, a bad number, a line
       after DONE or a missing last newline, and the run then fails on that
       line with nothing compared.
     - ``test_top_random.py::test_parser_stops_at_bad_line``
   * - C-28
     - ``tb_top`` wrote DONE and closed its log in the edge after the
       stream's end at which its port monitors still ran, so a record beat or
       interrupt change of that cycle was lost from the log.
     - low
     - The log is closed on the falling edge after that cycle, with DONE
       still giving the cycle of the edge.
     - ``test_top_random.py::test_last_edge_logged``
   * - C-29
     - A drain's final window of 9 rounds (flooding, 2 restarts, OSC 3)
       left its last record beat 4,628 cycles after the DRAIN write, against
       the bound of 4,608. The budget ended an iteration by D - TAIL, but
       the window needed 200 cycles from that iteration's last accepted slot
       to its last record beat: the write phase (45), the decision (10), the
       header and the readout of both engines (89) and the record (56).
       TAIL = 160 left out the write phase, and the final window's readout
       takes 3 requests per type for each of its 3 rounds beyond C.
     - high
     - An iteration is admitted only when its last write lands by the
       limit (now + I + P, and 2 I + 2 P + SETTLE for a restart), and the
       limit of a final window takes T = TAIL + 2 ceil(N/64) (R - C) in
       place of TAIL (interface section 6.6).
     - ``test_top_budget.py::test_tail_at_budget_stop[final]``,
       ``[final_full]``, ``[ordinary]``,
       ``test_budget.py::test_iteration_at_budget_edge``, with ``TOL_LONG=1``
       ``test_top_random.py::test_random_long_bounded[2017]``, the budget
       proof (``make formal``)
   * - C-30
     - While a swap to a smaller W was pending, the budget reserved time
       only for the queued windows of the active W and C. Window 0 at W 12,
       C 6 stopped by the budget with a swap to W 4, C 2 pending left the
       two windows after it at 4,717 and 4,692 cycles, against the bound of
       4,608.
     - high
     - While a swap is pending, the queued windows also include those that
       a valid staged W and C form from rounds already closed, with the
       staged BOUND and ZERO, and the earlier limit of the two is taken
       (interface section 6.6). ``tol_csr`` gives ``tol_window`` the staged
       configuration, and ``tol_window`` runs a second window queue over it.
     - ``test_top_budget.py::test_swap_to_smaller_window``
   * - C-31
     - A final window of W = 12 rounds kept all of its slots until the next
       window had loaded, although only its last round is read again. With
       the next window's rounds the ring was full from the creation of that
       window's last round to the end of its load. In the run traced, round
       24 began 6 cycles after round 23 ended and the ring head moved 134
       cycles after that end, and round 24 overflowed with the output ready.
     - medium
     - A final window keeps only its last round once it has loaded (section
       4.6), and its first tag is taken when it starts, because its other
       slots can take new rounds while it decodes.
     - ``test_top_random.py::test_overflow_after_final``, formal
       ``window.range`` (``a_closed``)
   * - C-32
     - The model of the random runs held a window until a record offer with
       the window's first tag, from any stream. A final window of one round
       of a later stream, started with the tag of an earlier stream's
       record and abandoned by a disable, was taken as done at once, so the
       model had one record, one window and one OSD failure more than the
       design (a long random seed).
     - low
     - The model matches a window only to the record offers of its own
       stream. The design was right (section 11.2).
     - ``test_top_random.py::test_abandoned_window_with_an_earlier_tag``
   * - C-33
     - The queue limit of ``tol_window`` came from a register after the
       staged queue was added, so at a window start or a flush it showed
       the former limit for one cycle, where the unit tests require the
       new window's deadline.
     - low
     - The active queue's limit passes straight on while no staged geometry
       runs, and the registered minimum of both queues is used only while a
       swap is pending.
     - ``test_frontend_unit.py::test_window_flush_points``,
       ``test_window_queue_limit``
   * - C-34
     - When iterations followed at full rate, the last pair of slot words of
       an iteration could still wait in the write buffer of
       ``tol_msgmem_msg`` behind a read-ahead fetch when slot 0 of the next
       iteration was written. That write was taken as the start of a new
       run and the buffer was cleared, so the pair was never written and the
       next iteration read old messages (a code of 26 qubits with two data
       slots per row, W 11, C 10, 66 slot words per iteration). A fetch
       could also read a pair one of whose words still waited in the
       buffer.
     - high
     - Only the first word of a pair whose second word never comes is
       dropped at a new run, complete pairs and the lone last word of an
       iteration are always written, a realignment no longer fetches, so a
       full buffer writes first, and buffered words are forwarded into a
       fetch.
     - ``test_msgmem.py::test_msgmem[follow_even]``, ``[follow_odd]``,
       ``[follow_restart]``, ``test_top_runs.py::test_message_words``,
       formal ``msgmem_msg``
   * - C-35
     - A restart that aborted an iteration in flight left that iteration's
       partial count of unsatisfied rows in ``tol_iterctl_measure``, and the
       count was added to the first iteration of the next run. With N 4,
       one check per type, W 3, C 1, CAP 6 and OSC 2, window 9 ran 5
       iterations for X where 4 converge.
     - high
     - The count is cleared when a new run starts, and an assertion
       requires a running count to hold rows of one iteration only.
     - ``test_engine.py::test_engine[restart_abort]``,
       ``test_top_runs.py::test_restart_counts``
   * - C-36
     - The running minimum of the candidate search in ``tol_decimate`` is
       kept across a restart in the same way as the count of C-35. A run's
       first candidate is used only when the run ends at its first decision,
       which oscillation cannot cause and CAP 1 causes with no iteration in
       flight, so the fault cannot be seen at the ports.
     - low
     - The candidate search is flushed at every new run.
     - none, because no input reaches it
   * - C-37
     - Post-processing took the reliability of its cluster from the
       posterior copy or the prior that still held the committed state,
       also when that state was credited by an earlier iteration than the
       window's last or a restart followed it. The cluster was then ordered
       by older values and the wrong variable was flipped (layered, CAP 2,
       counts tied in iterations 0 and 1).
     - high
     - After the sweep the reliability is read from the newest posterior
       in those cases, and the copy or prior is kept only for a state
       credited by the window's last iteration (interface section 6.7).
     - ``test_engine.py::test_osd_reliability``,
       ``test_top_runs.py::test_osd_older_state``
   * - C-38
     - A reset of one cycle in mid-traffic stopped the simulation on
       ``a_lse_valid`` of every ``tol_gkp_llr_lane`` and
       ``a_copy_flips_on_accept`` of ``tol_csr``, whose history reached back
       before the reset. The design itself left reset correctly.
     - low
     - These properties take their history from registers reset with the
       block, or are disabled until the first cycle after reset.
     - ``test_top.py::test_short_reset``
   * - C-39
     - A table read of the active copy that waited at a graph table, the
       noise table or the masks changed its request under its valid when a
       swap was performed while it waited, which breaks the table bus
       handshake.
     - medium
     - A waiting read keeps the copy of its first offer until it is taken,
       and the beat returns the data of either copy (interface section 9.3).
     - ``test_csr_unit.py::test_table_request_across_swap``,
       ``test_top_control.py::test_active_read_during_swap``, formal
       ``csr.bus_hold``
   * - C-40
     - A DRAIN accepted in the cycle after the last beat of a drain's final
       record had no effect, because the drain still read as pending until
       the record's done signal one cycle later. No final window ran and no
       DRAIN interrupt came.
     - high
     - The pending drain ends in the cycle of that done signal, so a DRAIN
       in the cycle after the last beat starts a new drain.
     - ``test_csr_unit.py::test_drain_end``,
       ``test_top_control.py::test_drain_after_final_record``
