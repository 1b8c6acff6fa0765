==================================
Toliman-BP architecture
==================================

1 Structure
===========

``tol_top`` holds the front end (``tol_ingest``, ``tol_gkp_llr``,
``tol_window``), two engines (``tol_bp_engine``, one per Pauli type),
``tol_commit`` and ``tol_csr``. Each engine is a structural wrapper around
``tol_graph``, ``tol_msgmem``, ``tol_cnp``, ``tol_vnp``, ``tol_iterctl``,
``tol_decimate`` and ``tol_osd``. Shared primitives are ``tol_lse``, the RAM wrappers
``tol_ram_1p`` and ``tol_ram_1r1w``, ``tol_fifo``, ``tol_rr_arbiter`` and
``tol_crc32``. Types, formats and limits are in ``tol_pkg``.

::

     s_axis 128b                                                      m_axis 64b
     ─────► tol_ingest ─► tol_gkp_llr ─► tol_window ───────► tol_commit ───────►
            tags, FIFO,   8 LSE lanes,   ring, windows, ▲    frame, masks,
            erasures      noise tables   drain, carry   │    records
                                            │ load      │ readout
                                   ┌────────▼───────────┴──┐
                                   │ tol_bp_engine X       │  graph, msgmem,
                                   │ tol_bp_engine Z       │  cnp, vnp,
                                   └───────────────────────┘  iterctl, decimate
     axil 32b ─► tol_csr: registers, counters, swap, interrupt ─────────► o_irq
     axi 64b  ─► tol_csr: table port and CRC, table bus to the noise tables,
                 the code tables of both engines and the logical masks

Every unit is reset by the one synchronous active-low reset. ``i_run`` is
high while a stream runs (ENABLE, no FLUSH, tables valid), and its falling
edge acts as a flush for every unit behind the port.

2 Front end
===========

2.1 Item stream
---------------

``tol_ingest`` turns accepted beats and round events into a stream of items
(``tol_pkg::ing_item_t``), at most one per cycle, in order. ``tol_gkp_llr``
replaces the wrapped samples of beat items by LLRs with a latency of
``LLR_LATENCY`` cycles, two more at most after a host read of the noise copy
in use has taken a beat's slot (interface section 9.3), and passes every other
item unchanged. ``tol_window``
accepts one item every cycle. The item kinds are:

=============  ==============================================================
Kind           Meaning
=============  ==============================================================
ITEM_BEAT      eight samples of a round, ``typ`` and ``beat`` index, round
               ``tag`` and ``slot``, acceptance cycle in ``stamp``,
               ``noise_copy`` of the round, ``erase`` mask (clip, leak, or
               a lane at or beyond N+M). The first beat of a round opens it.
               A first beat in a later slot than the next free one also
               enters erased rounds in the slots it skips, with the tags
               before its own and its stamp.
ITEM_CLOSE     the open round closes before all its beats arrived (tlast,
               idle timeout, drain, or an overflowed next round)
ITEM_ERASED    an erased round enters ``slot``, closed, ``stamp`` is now
               (only when the round after it overflows, and for overflowed
               rounds entering late)
ITEM_DRAIN     drain point, after the items of every round before it
=============  ==============================================================

``tol_window`` closes a round on its last beat, or when an ERASED, a DRAIN
or a beat of another round arrives, so back-to-back rounds need no extra
items and one beat per cycle is sustained. ``ITEM_OPEN`` is not used. Round
slots are allocated by ``tol_ingest`` in round order (slot = round number
modulo 24). ``tol_window`` reports the oldest round it still holds
(``o_ring_head``) so that ``tol_ingest`` knows the free slots. The events of
one beat (erased rounds, a close and two beats) are queued in a 32-item queue
that drains one item per cycle. Erased rounds created with a round that
enters the ring are carried by that round's first beat, so skips and
resynchronizations add no items. ERASED items are sent only when the new round
overflows, and its beats are then dropped, so the queue empties before more
items come. The ROUNDS count is paid out one round per cycle.

2.2 tol_ingest ports
--------------------

=======================  ========  ==============================================
Port                     Width     Meaning
=======================  ========  ==============================================
i_s_tvalid, i_s_tdata,   1, 128,   input stream
i_s_tuser, i_s_tlast     45, 1
o_s_tready               1         high out of reset
i_run                    1         stream enabled
i_gap, i_confirm         4, 4      CFG_INGEST
i_idle                   16        CFG_INGEST.IDLE
i_rate_interval          16        CFG_RATE.INTERVAL
i_rate_burst             4         CFG_RATE.BURST
i_n, i_m_x, i_m_z        11,11     active geometry
i_drain_req              1         pulse, CTRL.DRAIN written 1
i_noise_swap             1         pulse, accepted swap
o_noise_pending          1         rounds on the old noise copy still open
o_noise_swap_done        1         pulse, last old-noise round closed
i_ring_head              16        oldest round held by the ring
i_cycle                  32        free-running cycle counter
o_item_valid, o_item     1, -      ing_item_t
o_fault_inc              -         [FAULT_NUM][5] events this cycle
o_rounds_inc             1         a round entered the ring
=======================  ========  ==============================================

2.3 tol_window ports
--------------------

``tol_window`` keeps the ring (priors, syndrome bits, beat bitmaps and stamps),
forms detectors with the carry-in, schedules windows, drives the load and
readout ports of both engines, hands readout words to ``tol_commit`` and keeps
the drain and swap sequencing.

=========================  =====  =============================================
Port                       Width  Meaning
=========================  =====  =============================================
i_item_valid, i_item       1, -   llr_item_t
i_run                      1      stream enabled
i_cfg                      -      dec_cfg_t, active configuration
i_staged_cfg               -      dec_cfg_t, staged configuration of a swap
i_cycle                    32     cycle counter
o_ring_head                16     oldest round held
o_ring_level, o_backlog    5, 5   STATUS fields
o_busy                     1      a window is loading, decoding or reading out
o_drain_pending            1      drain requested and not complete
o_drain_done               1      pulse
i_swap_pending             1      a swap waits
o_swap_grant               1      between windows, no window will start
i_swap_done                1      pulse, swap performed or refused
o_ldx_valid, i_ldx_ready   1, 1   load beat to engine X (o_ldz_* for Z)
o_ldx_meas, o_ldx_round    1, 4   measurement beat, round in window
o_ldx_base                 11     first qubit q or first check j of the beat
o_ldx_prior                -      [NLANE] llr_t, lane l is q or j = base + l
o_ldx_det, o_ldx_lane      NLANE  detector bits, lane valid
o_start                    1      pulse, both engines loaded, decode
o_length                   4      rounds in the window
o_deadline                 32     deadline cycle
o_queue_limit              32     min over queued windows of D_q - q ZERO,
                                  with the staged geometry's windows while
                                  a swap is pending, o_deadline when none is
                                  queued
i_done_x, i_done_z         1      pulse, engine finished decoding
i_converged_x/z,           1, 1,  engine results, sampled when both done
i_budget_limited_x/z,      8, 4   pulses have arrived
i_iterations_x/z,
i_restarts_x/z
o_rdx_valid, i_rdx_ready   1, 1   readout request to engine X (o_rdz_* for Z)
o_rdx_meas, o_rdx_round    1, 4
o_rdx_base                 11     first qubit or first check
i_rdx_valid, i_rdx_bits    1, -   readout answer, NLANE bits, in request order
o_release                  1      pulse, readout complete, engines idle
o_hdr_valid, i_hdr_ready   1, 1   window header to tol_commit
o_hdr                      -      commit_hdr_t
o_word_valid, o_word       1, -   readout word to tol_commit, commit_word_t
=========================  =====  =============================================

Loading writes, for each round, the data priors NLANE qubits per beat and the
ancilla priors and detectors NLANE physical checks per beat. The two engines
have their own load and readout ports because their check counts and samples
differ. Readout reads the
data decisions of the committed rounds and the measurement flips of the last
committed round, which are also kept as the next carry-in.

Each type keeps its ring in eight one-read one-write banks of 80-bit words
(one beat of eight samples per word, 27 words per slot at the full size) and
a row RAM with the beat bitmap of every closed round. A beat is written one
cycle after it arrives, and the bitmap of a round one cycle after it closes,
so the address, data and enable pins of every macro are driven from flops.
The first read of a window comes no earlier than two cycles after the close
of its last round, one cycle after that round's last write. The load
registers its read address for the next beat, so the read address pins are
driven from flops as well.

3 Engine
========

3.1 Pipeline
------------

The sequencer in ``tol_graph`` walks the layer sequence and issues one slot
per cycle to ``tol_msgmem``. A slot is 64 lane requests (bank, word address,
variable index) and a ``slot_info_t``. ``tol_msgmem`` splits a slot with bank
conflicts into conflict-free subsets with its round-robin arbiter and holds
``o_slot_ready`` low meanwhile, logs the subsets, reads the banks through the
read crossbar and reads the message word of the slot. It also holds
``o_slot_ready`` low while a load beat that it has taken is not yet written to
its bank, so the first slots of a window never read a word ahead of its prior.
``tol_vnp`` forms Q for every lane that arrives and keeps what the write needs
in a delay line. The lanes of a slot are gathered over its subsets and written
to a one-read one-write RAM as one word at the slot's last subset. The replay
reads that word and pops it at the slot's last replayed subset. ``tol_cnp``
collects the complete row, computes the new messages, the unsatisfied flag and
the decimation candidate, and pushes one result per row into a result FIFO.

The write phase of a layer starts ``RW_LATENCY`` (40) cycles after the cycle in
which its last subset was issued. ``tol_msgmem`` replays the logged subsets,
``tol_vnp`` pops its delay line and the check processor's result, and builds
the new words, which ``tol_msgmem`` writes through the write crossbar. The
sequencer pads each layer's read phase so that it never ends earlier than the
previous read end plus the previous layer's unpadded read length, so write
phases never overlap, and only the unpadded cycles are replayed. Idle cycles
between the slots of a layer (the odd-iteration idle cycle) are replayed.
A layer that shares variables with a layer whose writes are still in
flight (same round, or adjacent rounds of one group, including the previous
iteration) is held until those writes have landed.

The sequencer is the only unit that stalls. Everything behind it has a fixed
latency and per-lane valid bits.

3.2 Posterior words
-------------------

A posterior word (``post_word_t``) holds the prior, two posterior copies, the
best-decision bit, a 2-bit epoch and the detector bit. Data variable (q,t)
lives in bank (tN + q) mod NBANK at word (tN + q) / NBANK. Measurement variable
f(j,t) of group g, position k lives in bank 2k + (t mod 2) at word
DATA_WORDS + g ceil(W_MAX/2) + t/2, with DATA_WORDS = N_MAX W_MAX / NBANK.

The load writes the prior into both copies, its sign into the best-decision
bit and epoch ``EPOCH_LOADED``.
Iteration g of the window writes copy g mod 2 and epoch g mod 4; a restart
advances g by two so that every word reads as stale. A word read in iteration
g is

- in the layered schedule: copy g mod 2 when its epoch is g, copy (g-1) mod 2
  when its epoch is g-1, else the prior,
- in the flooding schedule: L is copy (g-1) mod 2 when its epoch is g-1 or g
  and g is not the first iteration of a run, else the prior, and the accumulator is copy g mod 2 when its epoch is g,
  else the prior.

Because every variable with an edge is written in every iteration, state i
stays in copy i mod 2 until iteration i+2 overwrites it. When a state becomes
the best, the first write of every word in the next iteration copies the sign
of the copy that holds it (or of the prior) into the best-decision bit. In
the flooding schedule a run that ends at the decision of its first iteration
is followed by a restart fix before that copy. The fix then writes the old
prior sign of the fixed word into its best-decision bit, and the next
iteration leaves that word's bit as it is. A variable without an edge is
never written after the load, so its best-decision bit keeps the prior sign.
The readout takes the sign of the prior, of a copy, or the best-decision bit, as
``tol_iterctl`` selects (``state_src_e``).

3.3 Message memory
------------------

One 512-bit word holds the 64 messages of a slot, addressed by the slot
number within the iteration. It is built from one-port RAM at twice the word
width: a pair of slots is read in one cycle and written in another, with a
two-word read-ahead buffer and a two-word write buffer. R_old of a slot is
read at its first subset and R_new written at the replay of its last subset.
The read-ahead fetches when it is empty and has priority over writes. A pair,
or the lone last word of an iteration, may be written in the cycle its last
word arrives, taking that word directly. An iteration with an odd slot count
gets one idle cycle from the sequencer just before its last slot, inside the
last layer's read phase, so it is logged and replayed and the lone word takes
two cycles on both streams. Without the idle cycle, or with it after the
iteration, the posterior Murphi model finds a write buffer overflow.

A window of one round (the final window of a short drain) has an iteration
shorter than the write latency, so a slot pair can be fetched before its new
messages are written. The read-ahead buffer therefore takes later writes of
the slots it holds, and a fetch takes the words of its pair that still wait
in the write buffer. Complete pairs and the lone last word of an iteration
are always written. After an iteration stopped early, the first slot of the
next run realigns the read-ahead, which leaves slot 1 at its head without a
RAM read, and the run's write of slot 0 drops an unpaired first word left by
the cut iteration.

3.4 Engine interfaces
---------------------

The following table lists the signals between the engine units. Arrays are
over NLANE lanes or NCP check processors.

====================================  =========  ==================================
Signal                                From, to   Meaning
====================================  =========  ==================================
slot_valid, slot_ready                graph,     slot handshake; ready low while
                                      msgmem     msgmem issues subsets or has load
                                                 beats not yet written
slot_lane[NLANE], slot_info           graph      lane_req_t, slot_info_t
slot_done                             msgmem     pulse, one cycle after the last
                                                 subset of a slot issued
rd_valid[NLANE], rd_word[NLANE],      msgmem,    lane data RD_LATENCY after issue,
rd_msg[NLANE], rd_lane[NLANE],        vnp        R_old, lane request, the slot's
rd_info, rd_subset_last                          info, last subset of the slot
cnp_valid[NLANE], cnp_q[NLANE],       vnp, cnp   q, hard decision, \|L\| (8 bits,
cnp_hd[NLANE], cnp_mag[NLANE],                   saturated), lane request
cnp_lane[NLANE], cnp_info,                       (variable, bank, address), info,
cnp_subset_last, cnp_det[NCP]                    last subset, detector bits
res_valid[NCP], res_msg[NCP][10]      cnp, vnp   result FIFO head, R_new at edge
                                                 2s + p for slot s, lane 2k + p
res_pop                               vnp, cnp   pop every processor at the end
                                                 of a layer's write phase
row_valid[NCP], row_unsat[NCP],       cnp,       per row when computed, with the
row_cand[NCP], row_info               iterctl,   decimation candidate (cand_t) of
                                      decimate   an unsatisfied row
wr_replay[NLANE], wr_info,            msgmem,    lanes of this replay cycle
wr_subset_last                        vnp
wr_valid[NLANE], wr_word[NLANE],      vnp,       new words and damped messages,
wr_msg[NLANE], wr_changed             msgmem,    VNP_WR_LATENCY after the replay
                                      iterctl    cycle; a hard decision changed
iter_start, iter_info                 iterctl,   issue one iteration
                                      graph
iter_issued, iter_cycles              graph,     last slot issued, iteration length
                                      iterctl
pipe_idle                             graph      no layer in flight
cmap_rd_en, cmap_rd_word,             msgmem,    check map port, 64 checks a word,
cmap_group[NLANE], cmap_pos[NLANE]    graph      one cycle latency
fix_valid, fix_cand, fix_copy,        iterctl,   restart, set the prior of one word
fix_done                              msgmem     from the sign of a copy
rd_source                             iterctl,   readout source, also the sign
                                      msgmem     source of a sweep
osd_start, sweep_done, osd_done       iterctl,   post-processing run: start before
                                      osd        the sweep, sweep rows and writes
                                                 complete, result ready
osd_row_rd_*, osd_cmap_rd_*,          osd,       one row entry, one check map entry
col_rd_*                              graph      or one column a cycle, answered
                                                 TAB_RD_LATENCY (2) cycles later
post_rd_*, post_ret_*, post_wr_*      osd,       one posterior word a request,
                                      msgmem     answers in request order
====================================  =========  ==================================

3.5 Post-processing
-------------------

``tol_osd`` sits in ``tol_bp_engine`` beside ``tol_iterctl`` and runs the
post-processing of interface section 6.7 after the window's last BP run and
before its readout. While it runs it owns the engine's table ports and the
OSD posterior port of ``tol_msgmem``, which goes through the same arbiter as
the readout words, so it never competes with the sequencer or the loader.

The sweep is an iteration issued by ``tol_iterctl`` in check-only mode.
``tol_vnp`` passes the readout sign as the hard decision and writes it into
the best-decision bit, and the check processors deliver one unsatisfied flag
per row. ``tol_osd`` keeps the rows of rounds below R as seeds, then reads
each cluster variable once through the posterior port. The variable list is
kept sorted by insertion, one variable per cycle, and the variable and check
lists are small content-addressed tables (VARS and CHECKS entries) that map a
variable or check to its column or row. One column-table word
holds every check of a data column, and the check list takes all new checks
of that word in one cycle, so the list build costs one cycle per variable
whatever the column weight. The matrix rows are filled from the row table.

The elimination array holds CHECKS rows of VARS + 1 bits in flops.
Each column takes two cycles: the pivot search over the rows, then the xor
of the pivot row into every other row with a 1 in that column. The flips
are written back as best-bit toggles through the posterior port, and
``o_done`` waits until every write has landed. The whole run after the
sweep is bounded by OSD_COST (494 cycles at 64 variables and 128 checks),
and an assertion checks that no run exceeds L_osd.

The following table lists the parameters of ``tol_osd``. ``tol_bp_engine``
passes its own NCP and limits and leaves VARS and CHECKS at their defaults.
Smaller lists serve the unit testbench and the layout, and every pipeline
stage is kept at any size.

============  ===================  ========================================
Parameter     Default              Meaning
============  ===================  ========================================
NCP           ``tol_pkg::NCP``     rows of one sweep layer
N_MAX, M_MAX  as in ``tol_pkg``    limits that the assertions check on the
W_MAX, G_MAX                       inputs
VARS          OSD_VARS (64)        cluster variables, at least 10 (the
                                   candidates of one row)
CHECKS        OSD_CHECKS (128)     cluster checks and seeds
============  ===================  ========================================

The following table lists the ports of ``tol_osd`` beyond clock and reset.

==============================  ======  ===================================
Port                            Width   Meaning
==============================  ======  ===================================
i_flush                         1       abort, lists cleared
i_start, i_commit, i_n          1,4,11  start before the sweep, R, N
i_sweep_done                    1       every sweep row delivered, writes
                                        landed
o_done, o_result                1, -    pulse, osd_result_t
i_row_valid, i_row_unsat,       -       sweep rows from ``tol_cnp``
i_row_info
o_row_rd_*, i_row_*             -       row table, data TAB_RD_LATENCY
                                        (2) cycles after the request
o_cmap_rd_*, i_cmap_*           -       check map
o_col_rd_*, i_col_*             -       column table, count and 8 checks
o_post_rd_*, i_post_ret_*       -       posterior reads, returned in order
o_post_wr_*, i_post_wr_idle     -       best-bit writes
==============================  ======  ===================================

``i_flush`` takes effect from the cycle after the one in which it is high. A
run whose ``o_done`` falls in the cycle of ``i_flush`` is complete, so
``o_done`` is raised with the run's result after its last best-bit write has
landed. A flush in an earlier cycle abandons the run, and neither ``o_done``
nor a posterior read or write of that run follows it.

When a window stops unconverged and CFG_ALGO.OSD is set, ``tol_iterctl``
tests ``now + L_osd`` against the budget limit, with L_osd = I + P +
``OSD_SETTLE`` + ``OSD_COST``. If it fits, the sequencer issues one more
iteration with the ``sweep`` flag of ``slot_info_t`` set, and ``tol_osd``
runs once the sweep's writes have landed. If it does not fit, the window is
flagged budget-limited.
With OSD set, every iteration and restart of the window keeps L_osd in
reserve in its own fit test. The sweep is not counted as an iteration.

In a sweep slot ``tol_vnp`` sends the readout sign of each word (prior, copy
or best bit, as ``rd_source`` selects) to the check processors as its hard
decision and stores it in the best-decision bit. Both copies and the word's
own epoch are written back unchanged, the epoch travelling in the R_old field
of the delay line, and both damping weights are zero, so the damped messages
are 0. Those messages are never read, because the next iteration of the
engine is the first of a run. ``tol_decimate`` and the row count of
``tol_iterctl`` ignore sweep rows. After the sweep the readout takes the best
bit.

The column table (``tol_graph_columns``) holds two 64-bit host words per data
column in two RAMs, one per word, so that a column is read in one cycle. The
row table of each check processor is split the same way into two RAMs of one
word each. ``tol_osd`` reads the active copies of the row table, the check
map and the column table only while the sequencer and the message memory
leave them alone, which ``tol_bp_engine`` and ``tol_graph_tables`` assert.
Host reads and partial writes of these tables wait while ``tol_osd`` reads.
A host read of the row table also waits while the sequencer holds a row word
that it has read ahead, so ``tol_graph`` stops the sequencer at the engine's
done, and such a read then waits only while the engine decodes.

A posterior read or write of ``tol_osd`` enters ``tol_msgmem_port`` after the
readout and load beats, as an operation of one lane: data variable (q,t) at
bank (tN + q) mod NBANK, measurement variable (j,t) through the check map as
for a load beat. A read returns the word, its best bit and its reliability
RD_LATENCY + 2 cycles after its issue. The reliability is the magnitude of
the value the sweep took its sign from, or for the best bit the magnitude of
the newest copy (copy epoch mod 2) when its sign equals the best bit and 0
otherwise. A write is issued in the cycle the arbiter takes it and lands one
cycle later. ``o_post_wr_idle`` is low while a write is between the port and
the banks.

4 Commit and output
===================

``tol_commit`` takes a header per window and the readout words, xors the data
decisions of the committed rounds into the net correction, computes the
logical flips one mask word per cycle for each type, updates the Pauli frame
and sends the record. It holds one record while the output is stalled and
accepts the next header only when the record before it has gone.

The masks of each type are held in one 64-bit ``tol_ram_1r1w`` of 2 K_MAX
ceil(N_MAX/64) words (``tol_commit_mask``), physical copy 1 above copy 0.
Every macro pin is driven from a flop, so the fold receives a mask word two
cycles after it issues the read, and a table read is answered three cycles
after it is taken. A table write with every strobe set goes to the write port
at once. A write with some strobes clear reads the stored word, merges its
bytes one cycle later and writes the result, and no other table request is
taken in those two cycles. Table reads and partial writes wait while the fold
owns the read port.

5 Registers and tables
======================

``tol_csr`` terminates both AXI ports, keeps the registers and counters,
computes the CRC of the shadow writes and resolves the copy bit of a table
address into a physical copy (``active_copy``). It drives one internal table
bus (``tab_req_t``) to the owners of the tables: the noise table in
``tol_gkp_llr``, the graph tables in each ``tol_graph``, and the masks in
``tol_commit``. Each owner has ``ready``, ``rvalid`` and ``rdata`` and answers
reads in order. The swap is performed when ``tol_window`` grants it: the
geometry and CRC are checked, the active copy flips, the staged registers are
latched into ``dec_cfg_t``, and ``tol_ingest`` moves new rounds to the new noise
copy.

6 Engine ports
==============

The following table lists the ports of ``tol_bp_engine``. The parameter
``TYPE`` selects the Pauli type, whose check count and tables it uses.

=============================  ========  ===========================================
Port                           Width     Meaning
=============================  ========  ===========================================
i_run, i_cycle                 1, 32     stream enabled, cycle counter
i_cfg, i_active_copy           -, 1      dec_cfg_t, physical copy of active tables
i_tab_valid, i_tab             1, -      table bus (row, cmap, group, layer, column
                                         tables)
o_tab_ready, o_tab_rvalid,     1, 1, 64  table bus answer
o_tab_rdata
i_shadow_g                     6         staged group count of this type
o_shadow_ok, o_shadow_slots    1, 10     shadow group table valid, sum of slots
i_ld_valid, o_ld_ready         1, 1      load beat
i_ld_meas, i_ld_round,         1, 4, 11  kind, round, first qubit or check
i_ld_base
i_ld_prior, i_ld_det,          -         [NLANE] priors, detector bits, lane valid
i_ld_lane
o_idle                         1         ready to load a window
i_start, i_length              1, 4      decode the loaded window of i_length rounds
i_commit                       4         committed rounds R of the window
i_deadline, i_queue_limit      32,32     budget inputs
i_backlog                      5         STATUS.BACKLOG
o_done                         1         pulse, decoding finished
o_converged, o_budget_limited  1, 1      results, valid from o_done to i_release
o_iterations, o_restarts       8, 4
o_osd                          -         osd_result_t, valid with o_done
i_rd_valid, o_rd_ready         1, 1      readout request
i_rd_meas, i_rd_round,         1, 4, 11  kind, round, first qubit or check
i_rd_base
o_rd_valid, o_rd_bits          1, -      NLANE decision bits, in request order
i_release                      1         readout complete, back to idle
o_iter_len                     16        iteration length in use
i_commit                       4         committed rounds R of the window, taken
                                         with i_start
o_osd                          5         osd_result_t of the window, valid from
                                         o_done to i_release, 0 without OSD
=============================  ========  ===========================================
