=========================================
Toliman-BP interface specification
=========================================

1 Design
========

Toliman-BP decodes a stream of GKP homodyne samples into committed Pauli-frame
corrections. Samples enter on a 128-bit AXI4-Stream port, eight per beat, and
are turned into 10-bit log-likelihood ratios (LLRs). The LLRs of every syndrome
round are kept in a round ring. When the last round of a window has closed, two
belief-propagation engines, one per Pauli type, decode the window over the
spacetime graph of their own code. The first C rounds of the window are
committed, the window slides by C rounds, and one record per window leaves on a
64-bit AXI4-Stream port.

The block has one clock (``i_clk``, 384 MHz) and one synchronous active-low
reset (``i_rst_n``). Registers sit on a 32-bit AXI4-Lite port, code and noise
tables are written through a 64-bit AXI4 subordinate port, and one level
interrupt is provided. The instance sizes are parameters of ``tol_top``; the
full-size values are listed in section 2.2.

Everything seen at the ports is defined here. The register header
``sw/tol_regs.h`` carries the same register and field numbers for software.

2 Ports and parameters
======================

2.1 Ports
---------

The following table lists every port of ``tol_top``. Widths are at the
full-size parameters.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock, every port is synchronous to its rising edge
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_s_tvalid``
     - in
     - 1
     - input stream valid
   * - ``o_s_tready``
     - out
     - 1
     - input stream ready, low only in reset
   * - ``i_s_tdata``
     - in
     - 128
     - eight samples, lane i at bits [16i+15:16i]
   * - ``i_s_tuser``
     - in
     - 45
     - round tag, type, sample index, clip and leak flags (section 4.1)
   * - ``i_s_tlast``
     - in
     - 1
     - last beat of a round
   * - ``o_m_tvalid``
     - out
     - 1
     - output record valid
   * - ``i_m_tready``
     - in
     - 1
     - output record ready
   * - ``o_m_tdata``
     - out
     - 64
     - record beat (section 7)
   * - ``o_m_tlast``
     - out
     - 1
     - last beat of a record
   * - ``i_axil_awaddr``, ``i_axil_awvalid``, ``o_axil_awready``
     - 
     - 12
     - AXI4-Lite write address channel
   * - ``i_axil_wdata``, ``i_axil_wstrb``, ``i_axil_wvalid``, ``o_axil_wready``
     - 
     - 32, 4
     - AXI4-Lite write data channel
   * - ``o_axil_bresp``, ``o_axil_bvalid``, ``i_axil_bready``
     - 
     - 2
     - AXI4-Lite write response channel
   * - ``i_axil_araddr``, ``i_axil_arvalid``, ``o_axil_arready``
     - 
     - 12
     - AXI4-Lite read address channel
   * - ``o_axil_rdata``, ``o_axil_rresp``, ``o_axil_rvalid``, ``i_axil_rready``
     - 
     - 32, 2
     - AXI4-Lite read data channel
   * - ``i_axi_awid``, ``i_axi_awaddr``, ``i_axi_awlen``, ``i_axi_awsize``,
       ``i_axi_awburst``, ``i_axi_awvalid``, ``o_axi_awready``
     - 
     - 4, 20, 8, 3, 2
     - AXI4 write address channel
   * - ``i_axi_wdata``, ``i_axi_wstrb``, ``i_axi_wlast``, ``i_axi_wvalid``,
       ``o_axi_wready``
     - 
     - 64, 8
     - AXI4 write data channel
   * - ``o_axi_bid``, ``o_axi_bresp``, ``o_axi_bvalid``, ``i_axi_bready``
     - 
     - 4, 2
     - AXI4 write response channel
   * - ``i_axi_arid``, ``i_axi_araddr``, ``i_axi_arlen``, ``i_axi_arsize``,
       ``i_axi_arburst``, ``i_axi_arvalid``, ``o_axi_arready``
     - 
     - 4, 20, 8, 3, 2
     - AXI4 read address channel
   * - ``o_axi_rid``, ``o_axi_rdata``, ``o_axi_rresp``, ``o_axi_rlast``,
       ``o_axi_rvalid``, ``i_axi_rready``
     - 
     - 4, 64, 2
     - AXI4 read data channel
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

Where a row names several signals, its width column gives the widths of the
signals wider than one bit, in order. AXI4-Lite has no AWPROT or ARPROT and
AXI4 has no lock, cache, prot, QoS or user signals, because the block ignores
them.

2.2 Parameters
--------------

The following table lists the parameters of ``tol_top``. Proofs and layout use
a small instance (8 qubits, W_MAX 3, one check processor, two banks).

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Full size
     - Meaning
   * - ``N_MAX``
     - 1152
     - data qubits
   * - ``M_MAX``
     - 576
     - checks per type
   * - ``W_MAX``
     - 12
     - rounds per window
   * - ``G_MAX``
     - 36
     - groups per type
   * - ``K_MAX``
     - 64
     - logical masks per type
   * - ``NCP``
     - 32
     - check processors per engine, 2 x NCP lanes and banks
   * - ``MSG_WORDS``
     - 1152
     - message memory slot words per engine

3 Number formats and the LLR
============================

3.1 Formats
-----------

The following table gives the number formats.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Quantity
     - Format
     - Notes
   * - sample
     - s16, 12 fraction bits
     - units of sqrt(pi)
   * - wrapped sample X
     - s13, Q1.12
     - low 13 bits of the sample, range [-1, 1)
   * - noise entry Cq
     - u16, Q8.8
     - c = pi/(2 sigma^2), clamped into [1986, 17872] at write
   * - prior, posterior, LLR
     - s10, Q8.2
     - saturates at +/-511 (+/-127.75)
   * - message
     - s8, Q6.2
     - saturates at +/-127 (+/-31.75)

The values -512 and -128 are never produced, so negation never overflows.
``sat10`` and ``sat8`` below clamp to these ranges. ``>>`` on a non-negative
value and ``>>>`` on a signed value both round toward minus infinity.

3.2 Wrap
--------

A sample is wrapped by keeping its low 13 bits as a signed value, so the
samples +1 and -1 (codes +4096 and -4096) both become X = -4096. A sample whose
clip or leak flag is set is an erasure and gets LLR 0.

3.3 LLR
-------

For a wrapped sample X and noise entry Cq of its sample index, the LLR is
computed from the five terms, in units of 1/256,

::

    E_n = -((Cq * (X + 4096 n)^2) >> 24),   n = -2 .. 2

and the two-input log-sum-exp ``lse`` with 8 fraction bits and a correction
table at 1/32 resolution (section 3.4):

::

    even = lse(lse(E_-2, E_0), E_2)
    odd  = lse(E_-1, E_1)
    LLR  = sat10((even - odd + 32) >>> 6)

Over every 16-bit code and every sigma from 0.15 to 0.45 the result lies within
0.25 of the float64 value, and saturates with the correct sign where the float
value is beyond +/-127.75.

3.4 Log-sum-exp
---------------

``lse`` with F fraction bits and table resolution R bits is

::

    lse(a, b) = max(a, b) + T(|a - b|)
    T(d)      = TAB[d >> (F - R)]   if (d >> (F - R)) < 8 * 2^R, else 0
    TAB[i]    = floor(ln(1 + exp(-(i + 0.5) / 2^R)) * 2^F + 0.5)

The LLR stage uses F = 8, R = 5. The sum-product check update uses F = 4,
R = 4.

4 Input stream
==============

4.1 Beat format
---------------

A beat carries eight consecutive samples of one type of one round. The
following table gives the tuser fields.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - tag
     - round tag, modulo 2^16
   * - [17:16]
     - type
     - 0 X, 1 Z, 2 and 3 malformed
   * - [28:18]
     - index
     - sample index of lane 0, a multiple of 8
   * - [36:29]
     - clip
     - clip flag of lane i at bit 29+i
   * - [44:37]
     - leak
     - leak flag of lane i at bit 37+i

Lane i carries sample index ``index + i`` of its type. Indices 0 to N-1 are the
data modes (qubit q) and N to N+M-1 the ancillas (check j = index - N), where M
is the check count of that type. Lanes at or beyond N+M are ignored. A round has
``ceil((N+M_X)/8) + ceil((N+M_Z)/8)`` beats. ``i_s_tlast`` marks the last beat
of a round and is optional.

``o_s_tready`` is high in every cycle out of reset, so one beat per cycle is
accepted and the digitizer is never stopped. A beat is a transfer in a cycle
with ``i_s_tvalid`` and ``o_s_tready`` high.

4.2 Stream state
----------------

The block decodes only while CTRL.ENABLE is 1, CTRL.FLUSH is 0 and a valid
table set is active. In any other cycle every beat is dropped and counted as
FLUSHED, the ring is empty and no window runs. The first cycle in which all
three conditions hold starts a new stream. In a stream the block keeps the
current round tag, whether the current round is open, at most one held beat, a
resynchronization candidate and a round-token bucket.

4.3 Round-tag rules
-------------------

The digitizer sends the beats of a round in ascending (type, index) order, X
before Z, and the rules below rely on that order. Each well-formed beat is
checked in the order below. GAP is CFG_INGEST.GAP (1 to 15), CONFIRM is
CFG_INGEST.CONFIRM (1 to 15, where a written 0 is taken as 1), and d is the
tag of the beat minus the current tag, modulo 2^16, read as a signed 16-bit
value. The position of a beat is (type, index) with X before Z.

1. A beat whose type is 2 or 3, whose index is not a multiple of 8, or whose
   index is at or beyond N+M of its type is dropped and counted as MALFORMED.
   It has no other effect.
2. Before the first round of a stream every beat goes to rule 6, and a
   confirmed tag opens the first round (one token) with no erased rounds.
3. A beat whose tag equals the resynchronization candidate's tag, or that tag
   plus 1, goes to rule 6 whatever d is, unless d = 0. A beat on the current
   tag always goes to rule 4, so a resynchronization never opens a second
   round with the tag of the current one.
4. d = 0. A held beat is dropped and counted as CORRUPT_TAG. If the current
   round is open, a beat whose position was already accepted in the round is
   dropped and counted as DUP_BEAT, and any other beat is accepted. If the
   current round is closed the beat is dropped and counted as LATE.
5. -GAP <= d < 0. The beat belongs to a late or repeated round. It is dropped
   and counted as LATE, and a held beat is dropped and counted as CORRUPT_TAG.
6. Any other beat is held until the next well-formed beat. If a beat with the
   same tag is held, the tag is confirmed (rules 7 and 8). Otherwise a held
   beat with another tag is dropped and counted as CORRUPT_TAG and this beat
   is held. On confirmation the held beat is accepted only when its position
   is below the confirming beat's, and is otherwise dropped and counted as
   CORRUPT_TAG, so a corrupted last beat of one round never enters the next.
7. A confirmed tag with 1 <= d <= GAP advances the stream. The current round
   closes, d-1 erased rounds are inserted for the skipped tags (each counted
   as MISSING), and the round of the confirmed tag opens with the confirmed
   beats. Every round created, erased or received, takes one token from the
   bucket. If the bucket has fewer than d tokens, nothing changes and both
   beats are dropped and counted as CORRUPT_TAG. An advance clears the
   resynchronization candidate.
8. Any other confirmed tag (``|d| > GAP``, or a tag sent here by rule 3) is a
   resynchronization candidate. If the
   candidate is empty, or its tag is neither this tag nor this tag minus 1,
   the candidate becomes (tag, 1). If its tag is this tag minus 1 the
   candidate becomes (tag, count + 1), where a count of 15 stays 15. If its
   tag equals this tag it is unchanged. When the count is CONFIRM or more the
   stream resynchronizes: the current round closes, count - 1 erased rounds
   are inserted, one for each candidate tag before this one whose beats were
   dropped (each counted as MISSING), the round of this tag opens with the
   confirmed beats, RESYNC is counted and the candidate clears. This takes
   CONFIRM tokens, however many erased rounds it inserts. Without them, or
   below CONFIRM, both beats are dropped and counted as CORRUPT_TAG and the
   candidate keeps its new value.

A single beat with a corrupted tag therefore costs at most its own samples and
those of a beat held before it, and never moves samples into another round, a
stream whose tag counter restarts or jumps by more than GAP is followed after
CONFIRM rounds with its time base kept by erased rounds, and a tag that
advances on every beat opens no round at all. A jump of at most GAP ahead is
taken as missing rounds, and one of at most GAP behind as late rounds.

A resynchronization that the bucket refuses is tried again on the next
confirmed candidate tag. Because the count keeps growing, the rounds after it
are numbered exactly as if the first attempt had been taken, for any sequence
of refused and taken attempts. Only a candidate that runs past 15 rounds
before its attempt is taken loses the rounds beyond 15 from the numbering.

The round-token bucket holds up to CFG_RATE.BURST tokens (1 to 15), is full at
the start of a stream, and gains one token at every cycle s + k INTERVAL (s the
first cycle of the stream, k = 1, 2, ...), usable by a beat of that cycle.
The interval count runs while the bucket is full. INTERVAL 0 stops the
refill. It
bounds how fast rounds can be created whatever the tags do, except that a
resynchronization after refused attempts creates up to 15 rounds for its
CONFIRM tokens. Every stream is
followed only when BURST is at least GAP and CONFIRM, and CONFIRM is at most
GAP + 1. The reset values meet this.

4.4 Round close
---------------

The open round closes at the first of these events:

- every beat of both types has been accepted,
- a beat with ``i_s_tlast`` set has been accepted into it,
- another round opens (rules 7 and 8),
- a drain is requested,
- CFG_INGEST.IDLE cycles pass without a beat accepted or newly held, that
  is at the end of cycle c + IDLE for the last such beat in cycle c (0
  disables the timeout). Dropped beats do not restart the count. A held beat at that point is dropped and counted as
  CORRUPT_TAG, also when no round is open.

Samples of beats that never arrived are erased. The close stamp of a round is
the cycle in which its last beat was accepted. An erased round has every prior
0 and every syndrome bit 0, and its stamp is the cycle in which it entered the
ring.

4.5 Samples and erasures
------------------------

Every accepted sample with its clip flag set is counted as CLIPPED and every
one with its leak flag set as LEAK (a sample with both counts in both). Such a
sample is erased.

4.6 Round ring and overflow
---------------------------

The ring holds 24 rounds per type. Rounds are numbered r = 0, 1, 2, ... from
the start of a stream, erased rounds included, and enter the ring in that
order. A round committed by an ordinary window is held until the window that
follows has loaded, because that window needs the syndrome bits of the round
before its first. The final window of a drain frees its rounds when it has
loaded itself, except its last round, which is held until the next window has
loaded. Once a final window that ends at round D - 1 has loaded, the ring
therefore has room for rounds D - 1 to D + 22 until the next window has
loaded, whatever the length of the final window.

A round that must be created while the ring has no free slot, or while
earlier overflowed rounds still wait, is overflowed. Its beats are dropped, one
OVERFLOW is counted for the round, and the round enters the ring as an erased
round when a slot frees, so the numbering stays contiguous.

STATUS.BACKLOG is the number of closed rounds after the last round of the
window started last (every closed round before the first window starts).

5 Windows
=========

5.1 Spacetime graph
-------------------

A window of L rounds (L = W, or less for the final window of a drain) starts at
stream round b. For each type, with the code of that type (N data qubits, M
checks, parity-check matrix H), the variables are:

- a data variable e(q,t), q < N, t < L, with prior ``LLR(x(q, b+t))``,
- a measurement variable f(j,t), j < M, t < L, with prior
  ``|LLR(y(j, b+t))|``,

where x is the data sample and y the ancilla sample of that round. The syndrome
bit is m(j,r) = 1 when the ancilla LLR of check j in round r is negative (0 for
an erased sample). The detectors are

::

    d(j,0) = m(j,b) xor m(j,b-1) xor f_carry(j)
    d(j,t) = m(j,b+t) xor m(j,b+t-1),   t >= 1

with m(j,-1) = 0 and f_carry = 0 for the first window of a stream. Otherwise
f_carry(j) is the committed f(j, C-1) of the previous window. Check (j,t) joins
the data variables of row j of H in round t, f(j,t-1) when t >= 1, and f(j,t).
Its edges are ordered by the row table column order (section 9.2), then
f(j,t-1), then f(j,t). Variable index, used to break ties, is t N + q for
e(q,t) and N L + t M + j for f(j,t).

5.2 Window sequence
-------------------

Ordinary window k covers rounds b_k to b_k + W - 1 with b_0 = 0 and b_(k+1) =
b_k + C. It starts when its last round has closed, both engines are idle and
any pending swap has been performed. Its deadline is the close stamp of its
last round plus CFG_LATENCY.BOUND. Windows start, decode and leave in order,
and both engines decode the same window.

5.3 Drain
---------

Writing 1 to CTRL.DRAIN closes the open round and marks the last round created
before the request, including overflowed rounds still waiting for the ring, as
the drain point. A beat accepted in the cycle of the write comes before the
request. A held beat and the resynchronization candidate are kept. Ordinary
windows continue while more than W rounds up to the drain point remain
uncommitted. The remaining R <= W rounds are then decoded as one final window
of length R that commits all of them (C = R in its record). If R = 0 no final
window runs. Every round is committed exactly once either way. The final
window's deadline is CFG_LATENCY.BOUND after the later of the drain request
and the end of the readout of the window before it, which comes before that
window's record offers its first beat. Beats accepted after the request belong
to rounds after the drain point, and the window after the final window starts
at the next round with the final window's carry-in. The drain completes when
the final window's record has left, which clears STATUS.DRAIN_PENDING and
CTRL.DRAIN and sets IRQ bit DRAIN. With T the cycle in which the record's last
beat is accepted, a read accepted in cycle T still returns DRAIN_PENDING and
CTRL.DRAIN 1, and a DRAIN accepted in cycle T has no effect. A read accepted
from cycle T + 1 on returns both 0, and a DRAIN accepted from the cycle after
that record's last beat is a new drain. The DRAIN interrupt bit is read as
given in section 8.1.

A drain with R = 0 completes once its request has passed the item queue. For
its DRAIN write accepted in cycle Q, a read accepted from cycle Q + 20 on
returns DRAIN_PENDING and CTRL.DRAIN 0, a DRAIN accepted from cycle Q + 20 on
is a new drain, and a read accepted from cycle Q + 21 on returns IRQ bit DRAIN
set. A swap pending when the request has passed the queue delays the
completion until the swap has been performed. For a SWAP write accepted in
cycle S from Q + 15 to Q + 19, the cycles Q + 20 and Q + 21 above become S + 6
and S + 7.

No other event sets IRQ bit DRAIN. A drain cancelled by a flush clears
DRAIN_PENDING without setting it, and a DRAIN write without effect (section
8.2) changes neither.

The rule is applied when a window starts, so a window whose last round closed
before the request but which had not started (because windows were queued
behind a busy engine) can become the final window. For the window that ends
at the drain point, with its last round closed before the request, the split
is decided by which of two events reaches the window sequencer first: the
request, or the cycle in which that window can start. The request is taken by
the front end in the cycle after the CTRL write is accepted, exactly as a beat
accepted in the cycle of the write would be, and it passes the same item queue
(at most 32 items) behind every round created before it. A window can start
in the cycle after its last round's closing item arrives, and not before the
cycle after the readout of the window before it has ended, which is before
that window's record offers its first beat. No window starts in the cycle in
which the request arrives.

The following figures follow at the ports, with Q the cycle in which the CTRL
write is accepted, C the cycle in which the closing beat of the drain-point
round was accepted, E the cycle in which the first beat of the previous
window's record was accepted and L the cycle in which the last beat of the
record before that was accepted:

- Q <= C + 1 always gives the final window, because the request then follows
  the closing item directly.
- Q <= L - 47 gives the final window when the drain-point round did not
  overflow, because the previous window cannot have finished its readout
  before that record had left, and the request reaches the sequencer within
  17 + 32 cycles.
- Q >= C + 34 gives an ordinary window when the request also reaches the
  sequencer after the engines are free, that is Q >= E - 16 (or the window is
  the first of its stream), and no swap is pending, that is no CTRL write
  with SWAP set was accepted from the close of the previous window's last
  round (the start of the stream for the first window) to Q + 49.
- When the drain-point round was closed by the IDLE timeout, only the second
  figure decides, because C is defined by a closing beat.
- Any other request may give either split.

6 Decoding
==========

6.1 Messages and updates
------------------------

Every edge e of check (j,t) keeps a message R_e (s8) from the previous
iteration of the current run, taken as 0 in the first iteration of a run. When
the check is processed, for every edge:

::

    Q_e  = sat10(L_e - R_e)
    q_e  = sat8(Q_e)
    hd_e = 1 when L_e < 0

where L_e is the posterior of the edge's variable as defined by the schedule.
The check is unsatisfied when d(j,t) xor (xor of hd_e) = 1. The new message
Rn_e is computed from the q of the other edges of the check (section 6.2),
then damped:

::

    Rd_e = sat8(R_e + (((8 - BETA) * (Rn_e - R_e)) >>> 3))

and Rd_e replaces R_e. A check with a single edge gives Rn = 0.

6.2 Check update
----------------

Normalized min-sum (CFG_ALGO.SP = 0): the magnitude is
``(ALPHA * min |q_e'|) >> 4`` over the other edges e', and the output is
negative when d(j,t) xor (xor over the other edges of (q_e' < 0)) is 1.

Sum-product (CFG_ALGO.SP = 1): each q is scaled to 4 fraction bits (times 4),
and with ``lse`` at F = 4, R = 4 the box-plus is

::

    a [+] b = lse(0, a + b) - lse(a, b)

For the edges in order e_0 .. e_(n-1), forward values are F_0 = q_0,
F_i = F_(i-1) [+] q_i and backward values B_(n-1) = q_(n-1),
B_i = q_i [+] B_(i+1). The extrinsic value is B_1 for e_0, F_(n-2) for
e_(n-1) and F_(i-1) [+] B_(i+1) otherwise. It is negated when d(j,t) = 1 and
then Rn = sat8((value + 2) >>> 2).

6.3 Layered schedule
--------------------

An iteration processes the layers of the layer sequence in order, skipping
layers whose round is at or beyond L. L_e is the current posterior, which is
the prior until the variable is first written in the run, and every update
writes ``L = sat10(Q_e + Rd_e)``. The rows of one layer have disjoint
variables, so their order within the layer does not matter. An update changes
a hard decision when the sign of the written L differs from hd_e.

The iteration converges when no check of the iteration was unsatisfied and no
update changed a hard decision. The count of unsatisfied checks taken during
the iteration is credited to the state at its end, except that a count of 0
from an iteration that changed a hard decision is not credited at all.

6.4 Flooding schedule
---------------------

L_e is the posterior left by the previous iteration (the prior in the first
iteration of a run). Each variable accumulates a new posterior, starting from
its prior and adding every Rd_e of the iteration with ``acc = sat10(acc +
Rd_e)`` in layer sequence order. At the end of the iteration the accumulated
values become the posteriors, and a variable with no edge keeps its prior.

The count of unsatisfied checks taken during iteration i is credited to the
state left by iteration i-1 (for i = 0, the state of the priors of the run).
That state has converged when the count is 0, and the window then stops after
iteration i.

6.5 Runs, restarts and the best state
-------------------------------------

The state of the window is the vector of hard decisions (L < 0). A variable
in no check (a data column of H with no 1) keeps its prior as L, so every
state and every readout holds the sign of its prior. A run starts
from the priors with every message 0 and ends at convergence, after
CFG_ITER.CAP iterations, or on oscillation. Oscillation is declared when
CFG_ITER.OSC is not 0 and the smallest count of the run's iterations,
credited or not, has not decreased for OSC consecutive iterations.

The best state is the credited state with the smallest count, the earliest on
a tie, over every run of the window. A converged state is always best.

A run that ends without convergence is followed by a restart when fewer than
CFG_ITER.RESTARTS restarts have been made, the budget allows it (section 6.6)
and a decimation candidate exists. The candidate is the variable with the
smallest ``min(|L_e|, 255)`` over every edge of every unsatisfied check of the
run's last iteration, the lowest variable index on a tie. The restart sets its prior to
+511 when its hard decision at the end of the run is 1, and to -511 otherwise.
A prior fixed this way stays fixed for the rest of the window. A run that ends
on oscillation with no restart possible continues until the cap.

The window stops on convergence, when no further run or iteration may start,
or when the budget forbids the next iteration. It then commits the best state,
or the hard decisions of the priors when no state has been credited, and is
flagged unconverged unless it converged.

6.6 Cycle budget
----------------

An iteration starts at cycle ``now`` only when

::

    now + I + P <= min(D - T, min over queued windows q (D_q - T - q ZERO))
                   - BACKLOG * STEP

where D is the window's deadline, D_q the deadline of the q-th window queued
behind it (q = 1, 2, ...), I the iteration length, P the write phase, T the
tail of the window, ZERO = CFG_COST.ZERO, STEP = CFG_BUDGET.STEP and BACKLOG
is STATUS.BACKLOG. I is the larger of CFG_COST.ITER and the longest iteration
measured since the last swap (REG ITER_LEN). P is the longest time measured
since the last swap from the cycle in which an iteration's last slot is
accepted to the cycle of its last write, and I + 44 until one has been
measured. An iteration that begins at cycle b accepts its last slot by b + I
and writes last by b + I + P, so an iteration admitted by the rule writes
last by its right side. A window that cannot run its first iteration commits
the hard decisions of its priors and is flagged budget-limited, as is a window
in which the budget stopped an iteration or restart that would otherwise have
run.

The tail T covers the time from the window's last write to the last beat of
its record, which is taken by the decision, the readout of both engines and
the record. A window that commits C rounds has T = TAIL = CFG_BUDGET.TAIL.
The final window of a drain commits R rounds, and its readout takes
ceil(N/64) more requests per type for each round beyond C, so

::

    T = TAIL + 2 ceil(N/64) max(R - C, 0)

where C and N are those of the window's configuration, and a sum above
65,535 is taken as 65,535.

The queued windows are the ordinary windows that the active W and C form
behind the decoding window from rounds already closed. Window q starts q C
rounds after the decoding window, and D_q is the deadline that its last round
gives it (section 12).

While a swap is pending, the windows that follow the decoding window can
instead be those of the staged W and C, because whether the swap is accepted
is decided only at the swap point (section 9.5). A smaller staged W closes
them earlier, and their deadlines can then come before any of the active
geometry. The queued windows then also include the ordinary windows that the
staged W and C form from rounds already closed. Staged window q starts at the
first round after those the decoding window commits, plus (q - 1) times the
staged C, and its term is D_q - T - q ZERO with D_q taken with the staged
CFG_LATENCY.BOUND and ZERO the staged CFG_COST.ZERO. A staged geometry that
the swap would refuse (W outside 2 to W_MAX, C outside 1 to W-1, or W + C
above 23) adds no window. The staged registers are taken as they stood at
most 30 cycles before the test.

A restart decided at cycle ``now`` is made only when

::

    now + 2 I + 2 P + SETTLE <= min(D - T, min over queued windows q (D_q - T - q ZERO))
                                - BACKLOG * STEP

with the same right side as above. SETTLE is 26 cycles (``RESTART_SETTLE``
in ``tol_pkg``). The restart first drains the engine: the iteration in flight
at the decision is finished (at most I), its last layer writes back (at most
P), then the pipeline settles, the decimated prior is fixed and the layer
walk restarts (at most SETTLE). The remaining I + P is the first iteration
of the new run, so that iteration always starts unless the right side has
fallen during the drain. I and P follow the pipeline because
they are measured, and ``tol_iterctl`` asserts in simulation that no restart
takes longer than I + P + SETTLE from its decision to the next begin, so a
longer settle shows up as an assertion failure, not as a late window.

With CFG_ALGO.OSD set, both tests keep room for post-processing (section
6.7) behind the work they admit. An iteration then starts only when
``now + I + P <= limit - L_osd`` and a restart is made only when
``now + 2 I + 2 P + SETTLE <= limit - L_osd``, where limit is the right side
above and L_osd is given in section 6.7. ZERO does not include
post-processing. With OSD clear both tests are exactly as above.

The iteration length is fixed for a configuration because the schedule does
not depend on data. An iteration whose slot count is odd takes one idle cycle
more (section 9.6).

With the default table, W = 12, C = 6, an iteration cap of 24, the default
CFG_COST and CFG_BUDGET values and a gap limit and burst of at most 15, every
window's record leaves within 4,608 cycles of its deadline start.

6.7 Post-processing
-------------------

With CFG_ALGO.OSD set, each engine can follow its BP runs with
ordered-statistics decoding of order 0 (OSD) on the neighbourhood of the
committed checks that BP left unsatisfied. Let L be the length of the
window and R its committed rounds (C, or L for the final window of a
drain). Only checks (j,t) with t < R are used, because a check of a later
round holds variables that the next window decodes again.

OSD runs for a type when the window stops unconverged (a zero-iteration
window included), CFG_ALGO.OSD is set, and ``now + L_osd <= limit``, where
``now`` is the cycle in which the last write of the window's BP runs has
landed and the engine is idle, and limit is the right side of the fit test
of section 6.6. L_osd is

::

    L_osd = I + P + S + C_osd

with I and P as in section 6.6, S = 13 cycles (``OSD_SETTLE`` in
``tol_pkg``) and C_osd = 494 cycles (``OSD_COST`` in ``tol_pkg``). The
sweep takes one iteration and its write phase, I + P. S holds the cycles
that the run adds around the sweep and ``tol_osd``, and C_osd bounds
``tol_osd`` from the end of the sweep to its done, which follows its last
best-bit write. Neither depends on the tables. No OSD run takes longer than
L_osd from the decision to the done of the window, so its last best-bit
write also lands within L_osd. ``tol_iterctl`` asserts in simulation that
the sweep reaches ``tol_osd`` within I + P + S - 2 cycles of the decision
and that the window is done within L_osd. When OSD is due but L_osd does
not fit, the type is flagged budget-limited, OSD does not run and the BP
decision is committed.

The following table lists the parts of S, in cycles.

.. list-table::
   :header-rows: 1
   :widths: 80 20

   * - Interval
     - Cycles
   * - decision to the begin of the sweep
     - 2
   * - last write of the sweep, as ``tol_iterctl`` sees it, to the end of
       the sweep at ``tol_osd`` (idle margin of the sequencer and hand-over)
     - 9
   * - done of ``tol_osd`` to the done of the window
     - 2

The steps are the following.

1. Sweep. One iteration of the layer sequence (layers of rounds below L)
   is issued in a check-only mode. For every word read, the sign that the
   readout of section 6.5 would take (best state, posterior copy or prior)
   is the hard decision of the check, and the same sign is written into the
   word's best-decision bit. Nothing else in the word changes, and from then
   on the readout takes the best-decision bit. A variable in no check is not
   read by the sweep, and its best-decision bit holds the sign of its prior
   from the load on. The sweep is not counted as
   an iteration, so the iteration and restart counts of the record do not
   change.
2. Seeds. The seeds are the checks (j,t) with t < R that are unsatisfied in
   the sweep, in sweep order (layer sequence order, then row position k).
   With no seed, OSD ends with no change and the type is flagged
   SWEEP_SATISFIED.
3. Cluster variables. For every seed (j,t) the variables of the check are
   taken: e(q,t) for every column q of row j, f(j,t), and f(j,t-1) when
   t > 0. The decision of each is its best-decision bit after the sweep.
4. Reliability. The reliability of a variable is the magnitude (0 to 511) of
   the value that supplied its sign in the sweep, which is the posterior copy
   or the prior that holds the committed state. When the committed state was
   credited by an iteration before the window's last (or a restart followed
   it), the sign comes from the best-decision bit, and the reliability is then
   the magnitude of the newest posterior if its sign agrees with that bit and
   0 if it does not. The newest posterior follows the epoch rule, so it is the
   prior of the last run for a word that no iteration of that run has written.
5. Order. The variables are sorted by ascending reliability. Ties go data
   before measurement, then ascending round, then ascending q or j.
6. Cluster checks. The list starts with the seeds in seed order. Then, for
   every variable in sorted order, its checks are appended in the order
   below, each only when its round is below R and it is not yet listed:
   for e(q,t) the checks of column q in round t in column-table order, for
   f(j,t) first (j,t) and then (j,t+1).
7. Matrix. Row r is cluster check r and column c is variable c in sorted
   order. An entry is 1 when the variable belongs to the check (section
   5.1). The right-hand side is 1 for the seeds and 0 for every other row.
8. Elimination. Gauss-Jordan elimination over GF(2) treats the columns in
   sorted order. The pivot of a column is the first row, in row order, that
   has a 1 there and is not yet a pivot row. It is xored into every other
   row with a 1 in that column, right-hand side included. A column without
   such a row is skipped.
9. Result. The system is consistent when every row that is not a pivot row
   has a right-hand side of 0. Every pivot column whose pivot row has a
   right-hand side of 1 then has its variable's best-decision bit toggled,
   nothing else changes, and the type is flagged OSD_CORRECTED. Every
   detector of rounds 0 to R-1 is then satisfied by the committed state.

The row order changes only the order of work, not the result, so a
testbench can compare the flips alone. A window fails OSD, keeps its BP
decision and is flagged OSD_FAILED with the first reason of the following
list that holds:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Reason
     - Condition
   * - 2
     - more than OSD_CHECKS (128) seeds
   * - 1
     - more than OSD_VARS (64) cluster variables
   * - 2
     - more than OSD_CHECKS cluster checks, seeds included
   * - 3
     - inconsistent system

Unsatisfied checks of rounds R and later never make OSD fail. OSD_VARS,
OSD_CHECKS and COL_CHECKS_MAX (8) are parameters of ``tol_pkg``. The lists of
``tol_osd`` are sized by its own parameters VARS and CHECKS, which default to
OSD_VARS and OSD_CHECKS, and ``tol_top`` builds it at those defaults. A
``tol_osd`` built at other sizes applies the limits of the table at VARS and
CHECKS.

A flush during OSD abandons the window without a record, as during BP. A
swap request during OSD is performed after the window (section 9.5). The
final window of a drain runs OSD with R = L, so (j,L) is never a cluster
check.

C_osd is the longest run of ``tol_osd`` that its steps allow, with the wait
of its posterior words at the bank arbiter of ``tol_msgmem`` included. The
arbiter issues an operation in exactly as many subsets as the largest number
of its lanes on one bank (at most NLANE) and takes the next operation in the
cycle after the last subset. A posterior word has one lane, so it takes one
subset, and it waits only while an operation of another port still issues
its subsets. During OSD no other port has work, because the sweep has
written back and the sequencer is idle, the window is loaded, its readout
has not begun and no restart fix is pending. The wait is therefore 0, and
``tol_msgmem`` takes one posterior word a cycle, returns a read 10 cycles
after taking it and issues a write 3 cycles after taking it. The following
table gives the last cycle of each step, counted from the end of the sweep
at ``tol_osd``, with V = OSD_VARS and C = OSD_CHECKS. A run that fails ends
after the elimination or earlier.

.. list-table::
   :header-rows: 1
   :widths: 70 15 15

   * - Step
     - Cycle
     - At 64, 128
   * - seeds, one a cycle, and the last cluster read taken
     - V + 9
     - 73
   * - reads returned and inserted in reliability order
     - V + 23
     - 87
   * - check list and the last matrix row requested, one variable and one
       check a cycle
     - 2V + C + 27
     - 283
   * - matrix rows written and elimination, two cycles a column
     - 4V + C + 40
     - 424
   * - best-bit writes landed and done
     - 5V + C + 46
     - 494

C_osd is the last row at the sizes of ``tol_top``. ``tol_bp_engine`` asserts
in simulation that the posterior port takes every word in the cycle it is
offered during OSD (``a_osd_no_wait``), and ``tol_osd`` that no run takes
longer than 5 VARS + CHECKS + 46 cycles at its own sizes, plus the cycles in
which a word waited at its port (``a_cost_bound``). Only the unit testbench
of ``tol_osd`` makes words wait.

7 Output record
===============

One record per window leaves in window order. Bits not listed are 0. The
following table gives the record beat by beat, with NX = ceil(N/64),
MX = ceil(M_X/64) and MZ = ceil(M_Z/64).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Beat
     - Content
   * - 0
     - [31:0] window number since the stream start, [47:32] tag of the
       window's first round, [51:48] committed rounds, [55:52] window length,
       [56] final window of a drain
   * - 1
     - [7:0] iterations X, [15:8] iterations Z (every run, saturating at
       255), [19:16] restarts X, [23:20] restarts Z, [27:24] erased rounds in
       the window (inserted for skipped tags or overflowed), [28] converged X, [29] converged Z, [30] unconverged X,
       [31] unconverged Z, [32] budget-limited X, [33] budget-limited Z,
       [34] OSD_CORRECTED X, [35] OSD_CORRECTED Z, [36] OSD_FAILED X,
       [37] OSD_FAILED Z, [39:38] OSD_REASON X, [41:40] OSD_REASON Z,
       [42] SWEEP_SATISFIED X, [43] SWEEP_SATISFIED Z
   * - 2 .. 1+NX
     - X net correction, qubit 64b+i at bit i of beat 2+b
   * - next NX
     - Z net correction
   * - next MX
     - X boundary measurement flips f(j, C-1), check 64b+i at bit i
   * - next MZ
     - Z boundary measurement flips
   * - next 1
     - X logical flips, mask k at bit k
   * - next 1
     - Z logical flips
   * - next 1
     - X logical frame
   * - last 1
     - Z logical frame, with ``o_m_tlast``

The OSD bits of a type (section 6.7) are all 0 when OSD did not run for it,
so with CFG_ALGO.OSD clear every record is the same as without
post-processing. OSD_REASON is 0 unless OSD_FAILED is set. Converged and
unconverged keep their meaning for BP, so a type can be unconverged and
OSD_CORRECTED.

The net correction of a type is the xor over the committed rounds t < C of the
committed e(q,t). The logical flip k is the parity of the net correction and
mask k of that type. The Pauli frame of a type is the xor of every net
correction since the stream start, this record's included, and the logical
frame bit k is its parity with mask k. The boundary flips are the carry-in of
the next window.

The record honours ``i_m_tready``. Backpressure delays records and never loses
one. While the output is stalled, windows wait, the ring fills and rounds
overflow (section 4.6).

8 Registers
===========

8.1 Map
-------

The AXI4-Lite port has 32-bit registers at the byte addresses below. Reads of
an unmapped or unaligned address return 0 with DECERR and writes to it are
ignored with DECERR. Writes to read-only registers are ignored with OKAY. Byte strobes are
honoured. The port takes one write and one read at a time. Once a write's
address (or data) has been accepted, AWREADY (or WREADY) stays low up to and
including the cycle in which its response is accepted, and ARREADY is low
while RVALID is high. The following table lists the registers.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Address
     - Name
     - Access
     - Content
   * - 0x000
     - ID
     - RO
     - 0x544F4C42
   * - 0x004
     - VERSION
     - RO
     - [31:16] major, [15:0] minor, 0x00010000 (1.0)
   * - 0x008
     - CTRL
     - RW
     - [0] ENABLE, [1] FLUSH, [2] DRAIN, [3] SWAP, [4] CRC_CLEAR
   * - 0x00C
     - STATUS
     - RO
     - [0] TABLES_VALID, [1] SWAP_PENDING, [2] SWAP_REFUSED, [5:3] REFUSAL,
       [6] DRAIN_PENDING, [7] BUSY, [12:8] RING_LEVEL, [20:16] BACKLOG,
       [21] NOISE_PENDING
   * - 0x010
     - IRQ_STATUS
     - W1C
     - one bit per event class (section 10), [15] WINDOW, [16] SWAP_DONE,
       [17] DRAIN
   * - 0x014
     - IRQ_ENABLE
     - RW
     - same bits
   * - 0x018
     - CRC_EXPECT
     - RW
     - CRC-32 the host expects over the shadow writes
   * - 0x01C
     - CRC_VALUE
     - RO
     - CRC-32 of the shadow writes so far
   * - 0x020
     - CODE_N
     - RW, S
     - [10:0] N
   * - 0x024
     - CODE_X
     - RW, S
     - [9:0] M, [15:12] COLW, [21:16] G, [30:24] K of type X
   * - 0x028
     - CODE_Z
     - RW, S
     - same for type Z
   * - 0x02C
     - CFG_WINDOW
     - RW, S
     - [3:0] W, [11:8] C
   * - 0x030
     - CFG_ALGO
     - RW, S
     - [0] SP, [1] FLOODING, [2] OSD, [8:4] ALPHA (1 to 16, reset 12),
       [14:12] BETA
   * - 0x034
     - CFG_ITER
     - RW, S
     - [7:0] CAP (reset 24), [11:8] RESTARTS, [19:16] OSC
   * - 0x038
     - CFG_LATENCY
     - RW, S
     - [15:0] BOUND (reset 4608)
   * - 0x03C
     - CFG_BUDGET
     - RW, S
     - [15:0] STEP (reset 144), [31:16] TAIL (reset 160)
   * - 0x040
     - CFG_COST
     - RW, S
     - [15:0] ITER (reset 144), [31:16] ZERO (reset 256)
   * - 0x044
     - CFG_INGEST
     - RW
     - [3:0] GAP (reset 8), [7:4] CONFIRM (reset 3), [23:8] IDLE (reset 256).
       CONFIRM 0 reads back as 0 and acts as CONFIRM 1 (section 4.3).
   * - 0x048
     - CFG_RATE
     - RW
     - [15:0] INTERVAL (reset 384), [19:16] BURST (reset 8)
   * - 0x04C
     - WINDOWS
     - RO
     - records sent since reset, modulo 2^32
   * - 0x050
     - ROUNDS
     - RO
     - rounds entered into the ring since reset, modulo 2^32
   * - 0x054
     - LATENCY_MAX
     - RW
     - largest window latency since reset or the last clear
   * - 0x058
     - ITER_LEN
     - RO
     - [15:0] iteration length I of section 6.6 for X, [31:16] for Z
   * - 0x100 + 4i
     - COUNTER_i
     - RW
     - saturating count of event class i (section 10)

Every field not listed reads 0. Registers marked S are staged: a write changes
the value read back at once, but the engines use the value latched by the last
accepted swap (section 9.5). CFG_INGEST and CFG_RATE apply at once. An IDLE
count or refill interval already running ends with the old or the new value,
and later ones use the new value. Reset values not given are 0. ALPHA outside
1 to 16 and CAP 0 are not supported, and the decoding that results from them
is not specified. COLW is the largest column weight of the type's parity-check
matrix (0 to 15), and OSD enables post-processing (section 6.7). COLW and the
column table are used only with OSD set.

A write takes effect in the cycle in which the later of its address and data
is accepted, and the units see the new value from the next cycle. A read
returns the value of the cycle in which its address is accepted.

The STATUS fields not defined elsewhere are the following. BUSY is 1 from the
start of a window until the readout of its record has ended (section 5.3).
RING_LEVEL is the number of closed rounds in the ring from the first round of
the window loaded last, or from the last round of a drain's final window once
it has loaded (from round 0 before the first window loads), and reads 0 while
no stream runs. NOISE_PENDING is 1 from an accepted swap until the round that
was open at the swap point has closed (section 9.5). DRAIN_PENDING, like
CTRL.DRAIN, reads 0 while no stream runs (section 4.2).

WINDOWS, the WINDOW interrupt bit, the UNCONVERGED, OSD_CORRECTED and
OSD_FAILED counts and LATENCY_MAX belong to the cycle in which the last beat of a record is accepted, and a read
accepted two cycles later or after returns them. For the final window of a
drain the DRAIN interrupt bit belongs to that cycle as well. Records completed while FLUSH
is 1 are included. The stream counts decided on an input beat, and their IRQ
bits, are returned by a read accepted four cycles after the beat or later,
and a CORRUPT_TAG of an IDLE timeout (section 4.4) by a read accepted in
cycle c + IDLE + 4 or later. TABLE_WRITE is returned by a read accepted one
cycle after the table beat or later, and CLAMPED by a read accepted once
BVALID of the beat's burst is high. The CRC and SWAP_REFUSE counts of a
refused swap and the SWAP_DONE bit of an accepted one, with their IRQ bits,
are returned by the first read that returns SWAP_PENDING 0 after the request
and by every later read.
ROUNDS counts every round that enters the ring, erased and overflowed rounds
included. A round created by a beat accepted fewer than 32 cycles before the
write that sets FLUSH or clears ENABLE may never enter the ring and is then
not counted. Only reset clears WINDOWS and ROUNDS.

ITER_LEN reads 0 in the first cycle after reset. From the next cycle it reads
the larger of the latched CFG_COST.ITER (144 after reset) and the longest
iteration measured since the last accepted swap.

8.2 Control
-----------

ENABLE and FLUSH are levels. Writing 1 to DRAIN requests a drain and writing 1
to SWAP requests a swap. Both read back as pending until done. Writing 1 to
CRC_CLEAR sets CRC_VALUE back to its initial value and reads 0. A DRAIN written
while a drain is pending, while FLUSH is 1 or while no stream runs has no
effect, and neither has a DRAIN in a write that also clears ENABLE or sets
FLUSH. A SWAP written while a swap is pending has no effect. A write with
SWAP and CRC_CLEAR both set clears the CRC first, so that swap is checked
against the CRC of the beats accepted after the write. A table write beat
accepted in the cycle of that write is written to the shadow but is not in
that CRC.

A beat accepted in the cycle of a CTRL write is handled with ENABLE and FLUSH
as they were before the write. So when a write sets FLUSH, the first beat
counted as FLUSHED is one accepted in the next cycle, and when a write
releases FLUSH, a beat in the cycle of the write is still FLUSHED.

REFUSAL gives the reason for the last refused swap: 1 CRC mismatch, 2 invalid
geometry, 3 N, M or K changed without a flush, 4 OSD set with a column
weight above 8. Where several hold, the lowest
number is given. An accepted swap clears SWAP_REFUSED and leaves REFUSAL
unchanged.

8.3 Counters and interrupt
--------------------------

A counter adds the number of events of its cycle and stops at 0xFFFFFFFF. A
write with at least one strobe bit set clears it, whatever the data, and
events of the same cycle are counted after the clear, so the counter then
holds their number. LATENCY_MAX is cleared the same way, and a latency of the
same cycle is then taken as the new maximum. An IRQ_STATUS bit is set by its
event and cleared by writing 1. When both happen in one cycle the bit stays
set.
``o_irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

A read and a write of one register accepted in the same cycle return the value
before the write.

9 Tables
========

9.1 Memory map
--------------

Tables are written through the AXI4 port. Every table exists in two copies, the
active copy that the engines read and the shadow copy that the host writes.
The byte address is decoded as in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Meaning
   * - [19]
     - 0 shadow copy, 1 active copy
   * - [18]
     - type, 0 X, 1 Z
   * - [17:15]
     - table: 0 row table, 1 check map, 2 group table, 3 layer sequence,
       4 logical masks, 5 noise table, 6 column table
   * - [14:3]
     - 64-bit word index
   * - [2:0]
     - byte, must be 0 for the first beat of a burst

The following table gives the size of each table in 64-bit words at the full
size. A word index at or beyond it, and table number 7, are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Table
     - Words
     - Word index
   * - row table
     - 2 G_MAX NCP
     - 2 (g NCP + k) and 2 (g NCP + k) + 1 for group g, position k
   * - check map
     - M_MAX / 4
     - j / 4 for check j
   * - group table
     - G_MAX
     - g
   * - layer sequence
     - G_MAX W_MAX / 4
     - i / 4 for entry i
   * - logical masks
     - K_MAX ceil(N_MAX/64)
     - k ceil(N_MAX/64) + w for mask k, qubits 64w to 64w+63
   * - noise table
     - (N_MAX + M_MAX) / 4
     - s / 4 for sample index s
   * - column table
     - 2 N_MAX
     - 2q and 2q + 1 for data column q

9.2 Word formats
----------------

The following table gives the content of each word.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Table
     - Content
   * - row table, word 0
     - [9:0] physical check of the row, 0x3FF at an unused position,
       column i at [26+11i:16+11i] for i = 0 .. 3
   * - row table, word 1
     - column i at [26+11(i-4):16+11(i-4)] for i = 4 .. 7
   * - check map
     - entry j at [16(j%4)+15:16(j%4)], position at [4:0], group at [13:8]
   * - group table
     - [5:0] row count (1 to NCP), [10:8] slots per row (2 to 5)
   * - layer sequence
     - entry i at [16(i%4)+15:16(i%4)], round at [3:0], group at [13:8]
   * - logical masks
     - qubit 64w+b of mask k at bit b
   * - noise table
     - entry s at [16(s%4)+15:16(s%4)], Cq in Q8.8
   * - column table, word 0
     - [3:0] COUNT (0 to 8), check i at [10i+13:10i+4] for i = 0 .. 5
   * - column table, word 1
     - check i at [10(i-6)+9:10(i-6)] for i = 6, 7

Positions below a group's row count hold rows, and positions at or beyond it
are unused and hold 0x3FF. A column value of 0x7FF marks an unused lane, and
the lanes of a row beyond its 2 (slots - 1) data lanes hold 0x7FF. Columns 2s
and 2s+1 of a row are its edges on data slot s. The group of position k of row
table group g is processed by check processor k, and every group has ``slots -
1`` data slots and one measurement slot. The layer sequence holds G W entries
for the W of CFG_WINDOW. The column table holds, for data column q, the
physical checks j of the rows of H with a 1 in column q, in ascending j, and
checks i >= COUNT are ignored. It is read only by post-processing, which
trusts it as it trusts the row table.

9.3 Writes, reads and responses
-------------------------------

Bursts must be INCR with AxSIZE = 3 and a first address whose byte field is
0. Every other burst is answered with SLVERR on every beat and writes nothing,
and its read beats return 0. The burst length is taken from AxLEN, and
``i_axi_wlast`` must be set on the last beat exactly, because it is not used.
Each beat is decoded on its own address. A write beat is answered by the first
of the following rules that applies, and a burst's BRESP is the worst over its
beats (DECERR above SLVERR above OKAY):

- burst of another kind: SLVERR, nothing written,
- unmapped address: DECERR, nothing written,
- active copy: SLVERR, nothing written,
- shadow copy while a swap is pending: SLVERR, nothing written,
- otherwise OKAY, and the bytes whose strobe is set are written.

Every write beat answered with SLVERR or DECERR counts one TABLE_WRITE, and
read errors are not counted. A noise entry written outside [1986, 17872] is
stored clamped and counts one CLAMPED. An entry with one of its two strobe
bits set is first merged with its stored byte, and the merged value is
clamped, so its unstrobed byte can change.
Reads return the stored data with OKAY from either copy, or 0 with DECERR from
an unmapped address. The check map, group table and layer sequence keep only
the fields of section 9.2, and their other bits read 0. The row table,
logical masks, noise table and column table return every bit as stored
(bits [63:20] of column word 1 included). A read of the
active copy of a graph table may wait until no window is in decode. When a
swap is performed while a read beat of the active copy waits, the beat
returns the data of either copy.

A read of the noise copy that beats are using waits while beats of its type
read that copy back to back, but at most ceil((N_MAX + M_MAX)/8) cycles (216
at the full size). After that many cycles the next beat that reads the copy is
held for one cycle in ``tol_gkp_llr`` and the read takes its slot. A held beat
makes every item behind it one cycle late. Each cycle without an item from
``tol_ingest`` takes one cycle of that delay back, and the delay never exceeds
two cycles. No item is dropped and the stage still takes one item every cycle.

The bound holds whatever the type, order and rate of the beats, except that
no beat is held while two are outstanding. A read that reaches the bound in
that state is taken at most 4 cycles after the last item of the current run
of back-to-back items. At one round per 768 cycles a run of items is at most
one round long (432 beats at the full size and a few round items). Such a
run holds at most two beats, so the bound always holds, and the delay is back
to 0 before the next round.

The cost of a held beat is one cycle on the arrival of its round at
``tol_window``. The close stamp (section 4.4) is taken in ``tol_ingest``, so
a window can start up to two cycles later against its deadline. The budget
of section 6.6 counts from the deadline, so those cycles can cost an
iteration but never the latency bound.

Bursts of one direction are served one at a time in order, and reads and
writes are independent, so a read and a write of one word in flight together
may see either value.

9.4 CRC
-------

CRC_VALUE is the CRC-32 of IEEE 802.3 (reflected, polynomial 0x04C11DB7,
initial value and final inversion 0xFFFFFFFF, as zlib.crc32) over every write
beat answered OKAY since the last swap attempt, CRC_CLEAR or reset. Each beat
contributes 12 bytes in order: its byte address as 4 bytes, least significant
first, then its 8 data bytes, byte lane 0 first, with a byte whose strobe is
clear taken as 0x00.

9.5 Swap
--------

Writing 1 to CTRL.SWAP makes the swap pending. It is performed between two
windows, after the record of one window has been handed to the output and
before the next window loads, or at once when no window runs. At that point
the swap is refused when any of the following holds:

1. CRC_VALUE differs from CRC_EXPECT (counted as CRC and SWAP_REFUSE),
2. the staged geometry is invalid: N = 0 or above N_MAX, M above M_MAX, K
   above K_MAX, G = 0 or above G_MAX, W outside 2 to W_MAX, C outside 1 to
   W-1, W + C above 23, a group row count outside 1 to NCP or slot count
   outside 2 to 5 in groups 0 to G-1 of either type, or W times the sum of
   the slot counts of one type above MSG_WORDS (counted as SWAP_REFUSE),
3. N, M or K differs from the active value while tables are valid and FLUSH
   is 0 (counted as SWAP_REFUSE),
4. the staged CFG_ALGO.OSD is 1 and the staged COLW of either type is above
   8 (counted as SWAP_REFUSE). With OSD 0, COLW and the column table are
   not checked.

The checks are made at the swap point, once every write beat accepted up to
the cycle of the SWAP write has been written, on the staged registers and
CRC_EXPECT of that point. The swap point is not visible at the ports, so
whether a staged register or CRC_EXPECT written while SWAP_PENDING is 1 is
taken by that swap is free.

A refused swap sets STATUS.SWAP_REFUSED and REFUSAL and ends the pending
state, and its SWAP_REFUSE event sets IRQ bit 11 but not SWAP_DONE. An
accepted swap makes the shadow copy active and the active copy the shadow,
sets TABLES_VALID, clears SWAP_REFUSED, and latches every staged register, so
every window is decoded with one configuration. Both outcomes restart the CRC.
After an accepted swap the shadow copy holds the tables that were active
before it, so a host that changes any table must write the complete table set
again before the next swap.

The noise table swaps at the same point and applies to every round whose
first beat is accepted after it. Rounds already open keep the old copy. The
swap completes, SWAP_PENDING clears and IRQ bit SWAP_DONE is set only when the
last round that reads the old noise copy has closed, and only then does the
shadow accept writes again. A swap requested in the middle of a window waits
for the end of that window.

The first window that a swap reaches is fixed at the ports. For an ordinary
window k whose last round is closed by a beat (section 4.4), let C_k be the
cycle in which that beat is accepted and O_(k-1) the first cycle in which
``o_m_tvalid`` is high for the first beat of the record of window k-1. A SWAP
write accepted in cycle Q, and not ignored as in section 8.2, is performed
before window k when Q <= C_k + 20 or Q <= O_(k-1) - F, and after it
otherwise. F = 5 + K ceil(N/64) cycles, with N and the larger of K_X and K_Z
of the active configuration, or 3 cycles when both K are 0, because the
logical flips of the record of window k-1 take one cycle per mask word before
its first beat is offered. F is at most 5 + K_MAX ceil(N_MAX/64), which is
1157 cycles at full size, so Q <= O_(k-1) - 1157 meets the second condition
in every configuration. For the first window of a stream only the first
condition applies. The swap is performed before the first window in order that
meets the condition, and that window is the first one decoded with the new
configuration. A read of the noise copy in use can start a window up to two
cycles later (section 9.3), and a SWAP write accepted in cycle C_k + 21 or C_k
+ 22 can then be performed before window k or after it. When the last round of
an ordinary window is closed other than by a beat, only the second condition
is given, and a SWAP write accepted after that close that does not meet it can
be performed before that window or after it. The final window of a drain
starts as given in section 5.3.

9.6 Compiled tables
-------------------

A group is a set of at most NCP rows whose data columns are disjoint. Data
variable e(q,t) is held in bank (tN + q) mod 2 NCP, and measurement variable
f(j,t) in bank 2k + (t mod 2), where k is the position of check j in its
group. The table compiler orders each row's columns so that the lanes of every
data slot hit distinct banks, and orders the layer sequence so that dependent
layers (same round, or adjacent rounds of one group, including a layer and
itself in the next iteration) are at least ceil((40 + 2S)/S) layers apart for
S slots per layer (12 for the default table), so the engine never waits. A
layer waits until the write phase of every dependent layer in flight has
ended, which is 40 cycles plus its read length after that layer's read phase
ends. A table that breaks these rules is decoded exactly the same, only more
slowly. The iteration length of the default table is 144 cycles.

10 Faults and counters
======================

Each fault class and each post-processing class has a counter at
0x100 + 4i and IRQ bit i. Classes 15 to 17 have no counter, and their
addresses (0x13C to 0x144) are unmapped. The following table lists the
classes.

.. list-table::
   :header-rows: 1
   :widths: 6 18 76

   * - i
     - Class
     - Counted event and action
   * - 0
     - CLIPPED
     - accepted sample with its clip flag, erased
   * - 1
     - LEAK
     - accepted sample with its leak flag, erased
   * - 2
     - MISSING
     - erased round inserted for a skipped tag
   * - 3
     - LATE
     - beat dropped for a late or repeated round, or a closed round
   * - 4
     - DUP_BEAT
     - beat dropped because its sample index arrived already in the round
   * - 5
     - MALFORMED
     - beat dropped for a bad type or index
   * - 6
     - CORRUPT_TAG
     - beat dropped for an unconfirmed or rate-limited tag
   * - 7
     - RESYNC
     - stream resynchronized to a new tag sequence
   * - 8
     - OVERFLOW
     - round overflowed, its beats dropped, entered later as erased
   * - 9
     - CLAMPED
     - noise entry written out of range, stored clamped
   * - 10
     - CRC
     - swap refused for a CRC mismatch
   * - 11
     - SWAP_REFUSE
     - swap refused for any reason
   * - 12
     - UNCONVERGED
     - window committed with at least one type unconverged
   * - 13
     - TABLE_WRITE
     - table write beat answered SLVERR or DECERR
   * - 14
     - FLUSHED
     - beat dropped because no stream runs (section 4.2)
   * - 18
     - OSD_CORRECTED
     - window committed with at least one type OSD_CORRECTED
   * - 19
     - OSD_FAILED
     - window committed with at least one type OSD_FAILED

11 Reset, flush and concurrent requests
=======================================

11.1 Reset
----------

The block has one clock domain and one reset. While ``i_rst_n`` is low every
ready and valid output is low, ``o_irq`` is low, and no port accepts a
transfer. Reset clears every control state, empties the ring, every FIFO and
the output, sets every register to its reset value, clears the counters, the
frame and the CRC, and marks both table copies invalid, because RAM contents
are not reset. Every port accepts a transfer in the first cycle after reset
ends, except the AXI4 write data channel, which accepts the beats of a burst
from the cycle after the burst's address was accepted.

11.2 Flush
----------

While FLUSH is 1 (or ENABLE is 0) every beat is dropped and counted as
FLUSHED, a window in decode is abandoned without a record, the ring empties, a
pending drain is cancelled and the frame and window number are cleared. A read
accepted in the cycle of the write that sets FLUSH (or clears ENABLE) still
returns STATUS.DRAIN_PENDING and CTRL.DRAIN of a cancelled drain as 1, and a
read accepted in the next cycle or later returns them 0. A record whose first
beat is offered (``o_m_tvalid`` high) no later than two cycles after the cycle
of the FLUSH write is sent whole, whatever the backpressure. No record is
offered later, so a window whose record had not been offered by then, finished
or not, is abandoned. Tables, registers and counters are kept. A swap that
changes N, M or K is accepted only while FLUSH is 1. Releasing FLUSH starts a
new stream (section 4.2).

11.3 Requests that meet
-----------------------

The following table gives the outcome where two requests meet on one resource.
A cycle here is the cycle in which a transfer is accepted at the ports, and a
register write is accepted in the cycle of its later half.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - counter or LATENCY_MAX write and its event in one cycle
     - cleared, then the events counted or the latency taken
   * - IRQ_STATUS write 1 and the bit's event in one cycle
     - the bit stays set
   * - register read and write in one cycle
     - the read returns the old value
   * - AXI4-Lite write address and data in different cycles
     - the write takes effect in the cycle of the later one
   * - table write beat and SWAP write
     - beats accepted up to and in the cycle of the SWAP write are in the
       shadow, and in the CRC unless the write also sets CRC_CLEAR (section
       8.2), later beats get SLVERR until the swap completes
   * - table write beat and CRC_CLEAR in one cycle
     - the beat is written but is not in the CRC
   * - staged register or CRC_EXPECT write while a swap is pending
     - the order is free (section 9.5)
   * - SWAP write while a swap is pending
     - no effect
   * - swap request in the middle of a window
     - performed after that window, the next window uses the new tables
   * - swap request between the close of a window's last round and the
       window's start
     - performed before that window up to C_k + 20, or up to O_(k-1) - F
       while the window waits for the window before it (section 9.5)
   * - swap request while a window runs OSD
     - performed after that window, like any swap during a window
   * - flush while a window runs OSD
     - the window is abandoned without a record, as during BP
   * - drain and a window that runs OSD
     - the final window of the drain runs OSD with R = L (section 6.7)
   * - noise swap and the first beat of a round
     - a round opened before the swap point, or in its cycle, keeps the old
       copy, and the swap completes when that round closes
   * - beat and a CTRL write that changes ENABLE or FLUSH in one cycle
     - the beat is handled with the old values (section 8.2)
   * - drain and flush
     - the flush cancels the drain without setting IRQ bit DRAIN, a drain
       during a flush has no effect
   * - DRAIN in a write that also clears ENABLE or sets FLUSH
     - no drain, DRAIN_PENDING and IRQ bit DRAIN stay clear (section 5.3)
   * - flush and a record at the output
     - the record is sent whole when its first beat is offered no later
       than two cycles after the FLUSH write (section 11.2)
   * - drain request and a window start
     - section 5.3
   * - swap while a drain is pending
     - performed between two windows of the drain, like any swap
   * - X and Z engines finishing a window in different cycles
     - the record waits for both, and its content does not depend on the
       order
   * - host read of the active copy of a graph table and a window in decode
     - the read may wait until no window is in decode
   * - swap while a read beat of the active copy waits
     - the beat returns the data of either copy (section 9.3)
   * - host read of the noise copy in use and input beats
     - section 9.3
   * - AXI4 read and write of one word
     - the order is free
   * - output backpressure and a finished window
     - the window waits until the record before it has left, and no record
       is lost (section 7)

12 Latency
==========

The latency of a window is measured from its deadline start (the close stamp
of its last round, or for the final window of a drain the later of the drain
request and the end of the previous window's readout) to the cycle in which the last
beat of its record is accepted. The drain request is the cycle in which the
CTRL write with DRAIN set takes effect (section 8.1). LATENCY_MAX holds the
largest latency seen.
With the output ready, every window meets CFG_LATENCY.BOUND under the
conditions of section 6.6. The same holds with CFG_ALGO.OSD set, because every
iteration and restart leaves L_osd before the limit and OSD starts only when
L_osd fits (section 6.7).
