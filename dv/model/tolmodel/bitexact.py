# =============================================================================
# bitexact.py : transaction-level bit-exact model of tol_top
# =============================================================================
"""Transaction-level model of Toliman-BP, bit exact at the record level.

The model takes timed transactions and returns what leaves the block:

=============  ============================================================
Transaction    Meaning
=============  ============================================================
RegWrite       AXI4-Lite write (address, data, strobe) completed in a cycle
RegRead        AXI4-Lite read accepted in a cycle
TableWrite     one AXI4 write burst (address, beats, burst type, size)
TableRead      one AXI4 read of a single word
StreamBeat     one input stream transfer (tdata, tuser, tlast)
Idle           nothing, moves time on (idle timeouts, window ends)
=============  ============================================================

Transactions of one cycle are applied in the order: reads, stream beats,
table writes, register writes. A register write therefore acts from the
next cycle on, a table beat of the cycle in which SWAP is written still
reaches the shadow copy, and a read returns the value before any write of
its cycle. Counter clears and IRQ_STATUS clears keep the events of their
own cycle, as the specification requires.

Results are attributes of the model after ``run`` and ``finish``:

===================  ======================================================
Attribute            Content
===================  ======================================================
records              output records, each a list of 64-bit beats
windows              WindowView per record: rounds, priors, detectors,
                     per-type DecodeResult, e, f, net, boundary, frames
table_responses      (cycle, id, BRESP, per-beat responses) per burst
table_reads          (cycle, address, data, RRESP)
reg_responses        (cycle, address, BRESP) per register write
reads                (cycle, address, data, RRESP), data None where the
                     model does not know the value
counter_values       fault counters by class name
irq_status, irq      IRQ_STATUS and the level of o_irq
status()             STATUS fields the model knows
===================  ======================================================

Tables are held as 64-bit words exactly as written, and the decoder tables,
masks and noise entries are decoded from those words at every accepted
swap, so the model checks the word formats independently of the compiler.

Five quantities depend on decoder timing and are inputs here:

``budget``
    Iterations the cycle budget lets a window run. The default None never
    binds. Otherwise it is one value for every window, a dict keyed by
    window number or (stream, window), or a callable
    ``budget(stream, window, type)``, and each value is an int, an (X, Z)
    pair or a per-iteration callable as described in ``decoder``. The model
    cannot tell when the budget binds, so a window flagged budget-limited by
    the design must be replayed with the design's iteration counts.
``osd_fits``
    Whether L_osd fits when post-processing is due (OSD enabled, window
    unconverged). None, the default, always fits. Otherwise a bool, a dict
    keyed like ``budget`` or a callable ``osd_fits(stream, window, type)``,
    each value a bool or an (X, Z) pair. A window where it does not fit is
    flagged budget-limited and keeps its BP decision.
``overflow``
    Callable ``overflow(stream, round) -> bool`` naming the rounds that
    overflow the ring. Such a round counts one OVERFLOW, keeps its place in
    the tag rules, drops its beats without further counts and is decoded
    as erased. The default assumes that no round overflows, which holds
    while records leave within the latency bound and the output is ready.
``window_cycles``
    Cycles from a window's start to the hand-over of its record, an int or
    ``window_cycles(stream, window) -> int``. The default 0 decodes every
    window in the cycle its last round closes. This moves the point at
    which a pending swap is performed, which windows a flush abandons and
    the cycle of the UNCONVERGED and WINDOW events. Latency, LATENCY_MAX,
    ITER_LEN, BUSY, RING_LEVEL and BACKLOG are not modelled.
``drain_start``
    Callable ``drain_start(stream, first) -> bool or None`` for the window
    that starts at round ``first`` and ends at the drain point. True means
    it started after the drain request, so it is the final window of a
    drain, and the model holds it back until the request. False means it
    started before the request as an ordinary window, even where the
    model's own engines were still busy then. None, the default, leaves
    the choice to the model's own timing.

A RAM word that was never written reads 0 in the model, whereas the design
holds an unknown value.
"""

from __future__ import annotations

import zlib
from dataclasses import dataclass, field

import numpy as np

from . import decoder as decoder_module
from . import osd as osd_module
from .decoder import (CHECK_NONE, COLUMN_NONE, DecodeConfig, EngineTable,
                      WindowGraph)
from .fixed import clamp_noise, llr_int, signed, wrap13


# =============================================================================
# Constants
# =============================================================================

OKAY, SLVERR, DECERR = 0, 2, 3
RESP_RANK = {OKAY: 0, SLVERR: 1, DECERR: 2}

FAULTS = ("CLIPPED", "LEAK", "MISSING", "LATE", "DUP_BEAT", "MALFORMED",
          "CORRUPT_TAG", "RESYNC", "OVERFLOW", "CLAMPED", "CRC",
          "SWAP_REFUSE", "UNCONVERGED", "TABLE_WRITE", "FLUSHED")
IRQ_WINDOW, IRQ_SWAP_DONE, IRQ_DRAIN = 15, 16, 17
OSD_EVENTS = ("OSD_CORRECTED", "OSD_FAILED")
FAULT = {name: i for i, name in enumerate(FAULTS)}
FAULT.update({name: 18 + i for i, name in enumerate(OSD_EVENTS)})
IRQ_NUM = 20
IRQ_MASK = (1 << IRQ_NUM) - 1
COUNTER_MAX = 0xFFFFFFFF
CANDIDATE_MAX = 15  # resynchronization candidate count

REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_CRC_EXPECT = 0x018
REG_CRC_VALUE = 0x01C
REG_CODE_N = 0x020
REG_CODE_X = 0x024
REG_CODE_Z = 0x028
REG_CFG_WINDOW = 0x02C
REG_CFG_ALGO = 0x030
REG_CFG_ITER = 0x034
REG_CFG_LATENCY = 0x038
REG_CFG_BUDGET = 0x03C
REG_CFG_COST = 0x040
REG_CFG_INGEST = 0x044
REG_CFG_RATE = 0x048
REG_WINDOWS = 0x04C
REG_ROUNDS = 0x050
REG_LATENCY_MAX = 0x054
REG_ITER_LEN = 0x058
REG_COUNTER0 = 0x100

ID_VALUE = 0x544F4C42
VERSION_VALUE = 0x00010000

# read-write registers: (field mask, reset value)
RW_REGISTERS = {
    REG_IRQ_ENABLE:  (IRQ_MASK, 0),
    REG_CRC_EXPECT:  (0xFFFFFFFF, 0),
    REG_CODE_N:      (0x000007FF, 0),
    REG_CODE_X:      (0x7F3FF3FF, 0),
    REG_CODE_Z:      (0x7F3FF3FF, 0),
    REG_CFG_WINDOW:  (0x00000F0F, 0),
    REG_CFG_ALGO:    (0x000071F7, 12 << 4),
    REG_CFG_ITER:    (0x000F0FFF, 24),
    REG_CFG_LATENCY: (0x0000FFFF, 4608),
    REG_CFG_BUDGET:  (0xFFFFFFFF, 144 | (160 << 16)),
    REG_CFG_COST:    (0xFFFFFFFF, 144 | (256 << 16)),
    REG_CFG_INGEST:  (0x00FFFFFF, 8 | (3 << 4) | (256 << 8)),
    REG_CFG_RATE:    (0x000FFFFF, 384 | (8 << 16)),
}
STAGED = (REG_CODE_N, REG_CODE_X, REG_CODE_Z, REG_CFG_WINDOW, REG_CFG_ALGO,
          REG_CFG_ITER, REG_CFG_LATENCY, REG_CFG_BUDGET, REG_CFG_COST)
READ_ONLY = (REG_ID, REG_VERSION, REG_STATUS, REG_CRC_VALUE, REG_WINDOWS,
             REG_ROUNDS, REG_ITER_LEN)

TAB_ROW, TAB_CMAP, TAB_GROUP, TAB_LAYER, TAB_MASK, TAB_NOISE, TAB_COL = \
    range(7)
TAB_COUNT = 7
INCR = 1

REFUSE_CRC, REFUSE_GEOMETRY, REFUSE_CHANGE, REFUSE_OSD = 1, 2, 3, 4

# record beat 1, post-processing bits of type p at LSB + p
HDR1_OSD_CORRECTED_LSB = 34
HDR1_OSD_FAILED_LSB = 36
HDR1_OSD_REASON_LSB = 38
HDR1_SWEEP_SATISFIED_LSB = 42


# =============================================================================
# Transactions
# =============================================================================

@dataclass
class RegWrite:
    cycle: int
    addr: int
    data: int
    strobe: int = 0xF


@dataclass
class RegRead:
    cycle: int
    addr: int


@dataclass
class TableWrite:
    """One AXI4 write burst; beats are (data, strobe) pairs."""

    cycle: int
    addr: int
    beats: list
    burst: int = INCR
    size: int = 3
    ident: int = 0


@dataclass
class TableRead:
    cycle: int
    addr: int


@dataclass
class StreamBeat:
    cycle: int
    tdata: int
    tuser: int
    tlast: int = 0


@dataclass
class Idle:
    cycle: int


_PHASE = {RegRead: 0, TableRead: 0, StreamBeat: 1, TableWrite: 2,
          RegWrite: 3, Idle: 4}


def tuser_of(tag, ptype, index, clip=0, leak=0):
    return ((tag & 0xFFFF) | ((ptype & 3) << 16) | ((index & 0x7FF) << 18)
            | ((clip & 0xFF) << 29) | ((leak & 0xFF) << 37))


def stream_transactions(beats):
    """StreamBeat transactions of (cycle, tdata, tuser, tlast) tuples."""
    return [StreamBeat(int(c), int(d), int(u), int(t)) for c, d, u, t in beats]


def compare_mask(addr):
    """Register bits whose read value the model knows."""
    if addr == REG_STATUS:
        return 0x0020007F
    if addr in (REG_LATENCY_MAX, REG_ITER_LEN):
        return 0
    return 0xFFFFFFFF


def write_records(path, records):
    """Expected output beats, one ``O <data hex> <tlast>`` line per beat."""
    with open(path, "w") as handle:
        for record in records:
            for i, beat in enumerate(record):
                handle.write(f"O {beat:016x} {int(i == len(record) - 1)}\n")


def image_transactions(writes, registers=(), cycle=0, burst=False):
    """Transactions of an image: table writes, then register writes.

    ``writes`` holds (byte address, data, strobe) tuples and ``registers``
    (address, value) pairs. Each table write is a one-beat burst unless
    ``burst`` is set, in which case runs of consecutive words are merged
    into INCR bursts of at most 256 beats.
    """
    out = []
    if burst:
        run = []
        for write in writes:
            if run and (write[0] != run[-1][0] + 8 or len(run) == 256):
                out.append(TableWrite(cycle, run[0][0],
                                      [(d, s) for _, d, s in run]))
                cycle += len(run)
                run = []
            run.append(write)
        if run:
            out.append(TableWrite(cycle, run[0][0],
                                  [(d, s) for _, d, s in run]))
            cycle += len(run)
    else:
        for address, data, strobe in writes:
            out.append(TableWrite(cycle, address, [(data, strobe)]))
            cycle += 1
    for address, value in registers:
        out.append(RegWrite(cycle, address, value))
        cycle += 1
    return out, cycle


# =============================================================================
# Sizes and configuration
# =============================================================================

@dataclass(frozen=True)
class Sizes:
    N_MAX: int = 1152
    M_MAX: int = 576
    W_MAX: int = 12
    G_MAX: int = 36
    K_MAX: int = 64
    NCP: int = 32
    MSG_WORDS: int = 1152
    RING_ROUNDS: int = 24

    @classmethod
    def of(cls, params):
        if params is None:
            return cls()
        if isinstance(params, cls):
            return params
        return cls(N_MAX=params.N_MAX, M_MAX=params.M_MAX,
                   W_MAX=params.W_MAX, G_MAX=params.G_MAX,
                   K_MAX=params.K_MAX, NCP=params.NCP,
                   MSG_WORDS=getattr(params, "MSG_WORDS_MAX",
                                     getattr(params, "MSG_WORDS", 1152)))

    @property
    def mask_words(self):
        return -(-self.N_MAX // 64)

    def table_words(self, select):
        return {
            TAB_ROW: 2 * self.G_MAX * self.NCP,
            TAB_CMAP: -(-self.M_MAX // 4),
            TAB_GROUP: self.G_MAX,
            TAB_LAYER: -(-(self.G_MAX * self.W_MAX) // 4),
            TAB_MASK: self.K_MAX * self.mask_words,
            TAB_NOISE: -(-(self.N_MAX + self.M_MAX) // 4),
            TAB_COL: 2 * self.N_MAX,
        }.get(select, 0)


@dataclass
class Config:
    """Staged registers as latched at a swap."""

    n: int
    m: tuple
    g: tuple
    k: tuple
    w: int
    c: int
    decode: DecodeConfig
    latency_bound: int
    budget_step: int
    budget_tail: int
    cost_iter: int
    cost_zero: int
    colw: tuple = (0, 0)

    @classmethod
    def from_registers(cls, regs):
        code = (regs[REG_CODE_X], regs[REG_CODE_Z])
        algo = regs[REG_CFG_ALGO]
        iters = regs[REG_CFG_ITER]
        return cls(
            n=regs[REG_CODE_N] & 0x7FF,
            m=tuple(value & 0x3FF for value in code),
            g=tuple((value >> 16) & 0x3F for value in code),
            k=tuple((value >> 24) & 0x7F for value in code),
            w=regs[REG_CFG_WINDOW] & 0xF,
            c=(regs[REG_CFG_WINDOW] >> 8) & 0xF,
            decode=DecodeConfig(sum_product=bool(algo & 1),
                                flooding=bool(algo & 2),
                                alpha=(algo >> 4) & 0x1F,
                                beta=(algo >> 12) & 0x7,
                                cap=iters & 0xFF,
                                restarts=(iters >> 8) & 0xF,
                                osc=(iters >> 16) & 0xF,
                                osd=bool(algo & 4)),
            latency_bound=regs[REG_CFG_LATENCY] & 0xFFFF,
            budget_step=regs[REG_CFG_BUDGET] & 0xFFFF,
            budget_tail=(regs[REG_CFG_BUDGET] >> 16) & 0xFFFF,
            cost_iter=regs[REG_CFG_COST] & 0xFFFF,
            cost_zero=(regs[REG_CFG_COST] >> 16) & 0xFFFF,
            colw=tuple((value >> 12) & 0xF for value in code))


@dataclass
class TypeTables:
    """Active tables of one type, decoded from the table words."""

    engine: EngineTable
    masks: np.ndarray
    noise: np.ndarray
    check_map: list
    problems: list
    columns: list = None


def _entry16(words, index):
    return (words[index // 4] >> (16 * (index % 4))) & 0xFFFF


def decode_tables(words, ptype, cfg, sizes):
    """TypeTables of type ptype from the word lists of one copy."""
    n, m, g_count, k_count = cfg.n, cfg.m[ptype], cfg.g[ptype], cfg.k[ptype]
    rows_words = words[(ptype, TAB_ROW)]
    problems = []
    groups = []
    slots = []
    for g in range(min(g_count, sizes.G_MAX)):
        word = words[(ptype, TAB_GROUP)][g]
        count = word & 0x3F
        slot_count = (word >> 8) & 0x7
        slots.append(slot_count)
        data_lanes = max(0, 2 * (slot_count - 1))
        rows = []
        for k in range(min(count, sizes.NCP)):
            low = rows_words[2 * (g * sizes.NCP + k)]
            high = rows_words[2 * (g * sizes.NCP + k) + 1]
            check = low & 0x3FF
            if check == CHECK_NONE:
                continue
            columns = [(low >> (16 + 11 * i)) & 0x7FF for i in range(4)]
            columns += [(high >> (16 + 11 * i)) & 0x7FF for i in range(4)]
            extra = [c for c in columns[data_lanes:] if c != COLUMN_NONE]
            if extra:
                problems.append(f"group {g} position {k} has columns beyond "
                                f"its data slots")
            used = tuple(c for c in columns[:data_lanes] if c != COLUMN_NONE)
            rows.append((k, check, used))
        groups.append(rows)

    layers = []
    layer_words = words[(ptype, TAB_LAYER)]
    for i in range(min(g_count * cfg.w, 4 * len(layer_words))):
        entry = _entry16(layer_words, i)
        layers.append(((entry >> 8) & 0x3F, entry & 0xF))

    mask_words = words[(ptype, TAB_MASK)]
    masks = np.zeros((k_count, n), dtype=np.uint8)
    for k in range(min(k_count, sizes.K_MAX)):
        for q in range(min(n, sizes.N_MAX)):
            word = mask_words[k * sizes.mask_words + q // 64]
            masks[k, q] = (word >> (q % 64)) & 1

    noise_words = words[(ptype, TAB_NOISE)]
    total = min(n + m, 4 * len(noise_words))
    noise = np.array([_entry16(noise_words, s) for s in range(total)]
                     + [0] * (n + m - total), dtype=np.int64)

    cmap_words = words[(ptype, TAB_CMAP)]
    check_map = []
    for j in range(min(m, 4 * len(cmap_words))):
        entry = _entry16(cmap_words, j)
        check_map.append(((entry >> 8) & 0x3F, entry & 0x1F))
    placed = {}
    for g, rows in enumerate(groups):
        for k, check, _ in rows:
            placed.setdefault(check, []).append((g, k))
    for j in range(m):
        where = placed.get(j, [])
        if len(where) != 1 or (j < len(check_map)
                               and check_map[j] != where[0]):
            problems.append(f"check {j} sits at {where}, check map says "
                            f"{check_map[j] if j < len(check_map) else None}")

    engine = EngineTable(n=n, m=m, groups=groups, layers=layers,
                         problems=list(problems))
    return TypeTables(engine=engine, masks=masks, noise=noise,
                      check_map=check_map, problems=problems,
                      columns=decode_columns(words[(ptype, TAB_COL)], n))


def decode_columns(words, n):
    """Checks of every data column q < n, in table order, COUNT of them.

    A COUNT above COL_CHECKS_MAX takes every one of the eight entries.
    """
    columns = []
    for q in range(min(n, len(words) // 2)):
        low, high = words[2 * q], words[2 * q + 1]
        entries = [(low >> (4 + 10 * i)) & 0x3FF for i in range(6)]
        entries += [(high >> (10 * i)) & 0x3FF for i in range(2)]
        count = min(low & 0xF, osd_module.COL_CHECKS_MAX)
        columns.append(tuple(entries[:count]))
    columns += [()] * (n - len(columns))
    return columns


# =============================================================================
# Windows
# =============================================================================

def window_inputs(rounds, previous, n, m, carry):
    """Flat priors and detectors of one type from per-round LLR vectors.

    ``rounds`` holds the LLR vectors (N + M, data first) of the window's
    rounds and ``previous`` the one of the round before it (None for the
    first window of a stream). Works on integer and float LLRs alike.
    """
    data = np.stack([np.asarray(r[:n]) for r in rounds])
    ancilla = np.stack([np.asarray(r[n:n + m]) for r in rounds])
    syndrome = ancilla < 0
    before = np.zeros(m, dtype=bool) if previous is None \
        else np.asarray(previous[n:n + m]) < 0
    detectors = syndrome ^ np.vstack([before[None, :], syndrome[:-1]])
    detectors[0] ^= np.asarray(carry, dtype=bool)
    prior = np.concatenate([data.ravel(), np.abs(ancilla).ravel()])
    return prior, detectors.ravel()


def commit_state(state, n, m, length, commit, masks):
    """Per-round e and f, net correction, boundary flips and logical flips."""
    e = np.asarray(state[:n * length], dtype=np.uint8).reshape(length, n)
    f = np.asarray(state[n * length:], dtype=np.uint8).reshape(length, m)
    net = np.bitwise_xor.reduce(e[:commit], axis=0) if commit \
        else np.zeros(n, dtype=np.uint8)
    boundary = f[commit - 1].copy() if commit else np.zeros(m, np.uint8)
    logical = (masks.astype(np.int64) @ net.astype(np.int64)) & 1 \
        if len(masks) else np.zeros(0, dtype=np.int64)
    return e, f, net, boundary, logical.astype(np.uint8)


def pack_bits(bits, words):
    """Little-endian 64-bit words of a 0/1 vector."""
    out = []
    bits = np.asarray(bits, dtype=np.uint8)
    for w in range(words):
        chunk = bits[64 * w:64 * w + 64]
        out.append(sum(int(b) << i for i, b in enumerate(chunk) if b))
    return out


@dataclass
class Round:
    number: int
    tag: int
    erased: bool
    overflow: bool = False
    closed: bool = False
    stamp: int = 0
    noise: tuple = None
    llr: list = None
    accepted: set = field(default_factory=set)


@dataclass
class WindowView:
    """Debug view of one decoded window."""

    stream: int
    number: int
    first: int
    length: int
    commit: int
    final: bool
    start: int
    tags: list
    erased: int
    types: list = field(default_factory=list)


@dataclass
class Stream:
    number: int
    start: int
    tag: int = None
    held: tuple = None
    candidate: tuple = None
    bucket: int = 0
    token_cycle: int = 0
    token_phase: int = 0
    idle_from: int = None
    rounds: list = field(default_factory=list)
    next_first: int = 0
    window: int = 0
    carry: list = None
    frame: list = None
    drain_point: int = None
    drain_cycle: int = 0

    @property
    def current(self):
        return self.rounds[-1] if self.rounds else None


# =============================================================================
# Block model
# =============================================================================

class BlockModel:
    """Bit-exact transaction-level model of tol_top (see module notes)."""

    def __init__(self, params=None, budget=None, overflow=None,
                 window_cycles=None, drain_start=None, debug=True,
                 osd_fits=None):
        self.sizes = Sizes.of(params)
        self.budget = budget
        self.osd_fits = osd_fits
        self.overflow = overflow
        self.window_cycles = window_cycles
        self.drain_start = drain_start
        self.debug = debug
        self.reset()

    # -------------------------------------------------------------------------
    # Reset and results
    # -------------------------------------------------------------------------
    def reset(self):
        self.now = 0
        self.regs = {addr: reset for addr, (_, reset) in RW_REGISTERS.items()}
        self.enable = False
        self.flush = False
        self.counters = [0] * IRQ_NUM
        self.counter_cycle = [-1] * IRQ_NUM
        self.counter_fresh = [0] * IRQ_NUM
        self.irq_status = 0
        self.irq_cycle = [-1] * IRQ_NUM
        self.copies = [self._blank_copy(), self._blank_copy()]
        self.active = 1
        self.tables_valid = False
        self.config = None
        self.tables = None
        self.table_epoch = 0
        self.noise_active = None
        self.crc = 0
        self.swap_pending = False
        self.swap_performed = False
        self.swap_refused = False
        self.refusal = 0
        self.noise_wait = None
        self.drain_pending = False
        self.stream = None
        self.streams = 0
        self.windows_sent = 0
        self.rounds_entered = 0
        self.busy_until = None
        self.in_flight = None
        self.graphs = {}
        self.records = []
        self.windows = []
        self.table_responses = []
        self.table_reads = []
        self.reg_responses = []
        self.reads = []
        self.events = []

    def _blank_copy(self):
        return {(p, s): [0] * self.sizes.table_words(s)
                for p in (0, 1) for s in range(TAB_COUNT)}

    def run(self, transactions):
        """Apply transactions in cycle order and return self."""
        order = sorted(enumerate(transactions),
                       key=lambda item: (item[1].cycle,
                                         _PHASE[type(item[1])], item[0]))
        for _, txn in order:
            self.apply(txn)
        return self

    def apply(self, txn):
        if txn.cycle < self.now:
            raise ValueError(f"transaction at cycle {txn.cycle} after "
                             f"cycle {self.now}")
        self._advance(txn.cycle)
        self.now = txn.cycle
        if isinstance(txn, StreamBeat):
            self._beat(txn)
        elif isinstance(txn, TableWrite):
            self._table_write(txn)
        elif isinstance(txn, TableRead):
            self._table_read(txn)
        elif isinstance(txn, RegWrite):
            self._reg_write(txn)
        elif isinstance(txn, RegRead):
            self.reads.append((txn.cycle, txn.addr) + self.read(txn.addr))

    def finish(self, cycle=None):
        """Move time to cycle (default: far enough for every timeout)."""
        if cycle is None:
            cycle = self.now + (1 << 24)
        self._advance(cycle)
        self.now = cycle
        return self

    @property
    def counter_values(self):
        return {name: self.counters[i] for name, i in FAULT.items()}

    # -------------------------------------------------------------------------
    # Counters and interrupts
    # -------------------------------------------------------------------------
    def _count(self, name, amount=1):
        i = FAULT[name]
        if amount <= 0:
            return
        self.counters[i] = min(COUNTER_MAX, self.counters[i] + amount)
        if self.counter_cycle[i] != self.now:
            self.counter_cycle[i] = self.now
            self.counter_fresh[i] = 0
        self.counter_fresh[i] += amount
        self._irq(i)
        self.events.append((self.now, name, amount))

    def _irq(self, bit):
        self.irq_status |= 1 << bit
        self.irq_cycle[bit] = self.now

    # -------------------------------------------------------------------------
    # Time
    # -------------------------------------------------------------------------
    def _advance(self, cycle):
        """Run internal events that happen before the given cycle."""
        while True:
            times = []
            stream = self.stream
            idle = (self.regs[REG_CFG_INGEST] >> 8) & 0xFFFF
            if stream and idle and stream.idle_from is not None and (
                    stream.held is not None or (
                        stream.current and not stream.current.closed)):
                times.append((stream.idle_from + idle, 0))
            if self.busy_until is not None:
                times.append((self.busy_until, 1))
            times = [item for item in times if item[0] < cycle]
            if not times:
                return
            when, kind = min(times)
            saved = self.now
            self.now = max(saved, when)
            if kind == 0:
                stream.idle_from = None
                self._drop_held(stream)
                if stream.current:
                    self._close(stream.current)
            else:
                self._window_done()
            self.now = max(saved, self.now)

    # -------------------------------------------------------------------------
    # Stream state
    # -------------------------------------------------------------------------
    def running(self):
        return self.enable and not self.flush and self.tables_valid

    def _start_stream(self, start):
        self.streams += 1
        burst = (self.regs[REG_CFG_RATE] >> 16) & 0xF
        cfg = self.config
        self.stream = Stream(number=self.streams - 1, start=start,
                             bucket=burst, token_cycle=start,
                             carry=[np.zeros(cfg.m[p], dtype=np.uint8)
                                    for p in (0, 1)],
                             frame=[np.zeros(cfg.n, dtype=np.uint8)
                                    for p in (0, 1)])

    def _stop_stream(self):
        """Flush: drop the ring, the window in decode and a pending drain."""
        self.stream = None
        if self.in_flight is not None:
            self.in_flight = None
            self.busy_until = None
        if self.drain_pending:
            self.drain_pending = False
        if self.noise_wait is not None:
            self._swap_complete()
        self._schedule()

    def _update_running(self):
        if self.stream is not None and not self.running():
            self._stop_stream()
        elif self.stream is None and self.running():
            self._start_stream(self.now + 1)

    # -------------------------------------------------------------------------
    # Token bucket
    # -------------------------------------------------------------------------
    def _tokens(self, stream):
        interval = self.regs[REG_CFG_RATE] & 0xFFFF
        burst = (self.regs[REG_CFG_RATE] >> 16) & 0xF
        elapsed = self.now - stream.token_cycle
        if elapsed > 0 and interval:
            stream.token_phase += elapsed
            gained = stream.token_phase // interval
            stream.token_phase %= interval
            stream.bucket = min(burst, stream.bucket + gained)
        stream.token_cycle = max(stream.token_cycle, self.now)
        stream.bucket = min(stream.bucket, burst)
        return stream.bucket

    # -------------------------------------------------------------------------
    # Input stream
    # -------------------------------------------------------------------------
    def _beat(self, txn):
        stream = self.stream
        if not self.running() or stream is None or txn.cycle < stream.start:
            self._count("FLUSHED")
            return
        cfg = self.config
        tuser = txn.tuser
        beat = {"tag": tuser & 0xFFFF, "type": (tuser >> 16) & 3,
                "index": (tuser >> 18) & 0x7FF, "clip": (tuser >> 29) & 0xFF,
                "leak": (tuser >> 37) & 0xFF, "tdata": txn.tdata,
                "tlast": bool(txn.tlast), "cycle": txn.cycle}
        ptype, index = beat["type"], beat["index"]
        if ptype > 1 or index % 8 or index >= cfg.n + cfg.m[ptype]:
            self._count("MALFORMED")
            return

        # first round
        if stream.tag is None:
            self._hold_or_confirm(stream, beat, None)
            return

        # candidate and its successor, never the current tag
        d = signed(beat["tag"] - stream.tag, 16)
        candidate = stream.candidate
        if candidate is not None and d != 0 \
                and (beat["tag"] - candidate[0]) & 0xFFFF in (0, 1):
            self._hold_or_confirm(stream, beat, d)
            return

        # current round
        current = stream.current
        if d == 0:
            self._drop_held(stream)
            if current.closed:
                self._count("LATE")
            elif (ptype, index) in current.accepted:
                self._count("DUP_BEAT")
            else:
                self._accept([beat])
            return

        # late round
        gap = self.regs[REG_CFG_INGEST] & 0xF
        if -gap <= d < 0:
            self._count("LATE")
            self._drop_held(stream)
            return

        self._hold_or_confirm(stream, beat, d)

    def _hold_or_confirm(self, stream, beat, d):
        """Hold a beat, or confirm its tag (d is None before the first round).

        Every confirmed tag outside 1 to GAP goes to the candidate. This
        includes -GAP <= d < 0, reached only by the candidate's successor.
        """
        held = stream.held
        if held is None or held["tag"] != beat["tag"]:
            self._drop_held(stream)
            stream.held = beat
            stream.idle_from = self.now
            return
        stream.held = None

        ingest = self.regs[REG_CFG_INGEST]
        gap = ingest & 0xF
        # CONFIRM reads back as written, and 0 acts as 1
        confirm = max((ingest >> 4) & 0xF, 1)
        tag = beat["tag"]
        resync = False
        if d is None:
            need, fill = 1, []
        elif 1 <= d <= gap:
            need = d
            fill = [(stream.tag + skip) & 0xFFFF for skip in range(1, d)]
        else:
            candidate = stream.candidate
            if candidate is None or candidate[0] not in (
                    tag, (tag - 1) & 0xFFFF):
                candidate = (tag, 1)
            elif candidate[0] != tag:
                candidate = (tag, min(candidate[1] + 1, CANDIDATE_MAX))
            stream.candidate = candidate
            if candidate[1] < confirm:
                self._count("CORRUPT_TAG", 2)
                return
            # Every candidate round before this one is filled, also when the
            # bucket refused earlier attempts, and CONFIRM tokens are taken.
            resync = True
            need = confirm
            fill = [(tag - back) & 0xFFFF
                    for back in range(candidate[1] - 1, 0, -1)]

        # rate limit
        if self._tokens(stream) < need:
            self._count("CORRUPT_TAG", 2)
            return
        stream.bucket -= need
        stream.candidate = None

        # new round with erased rounds before it
        current = stream.current
        if current is not None and not current.closed:
            self._close(current)
        for erased_tag in fill:
            self._new_round(stream, erased_tag, erased=True)
            self._count("MISSING")
        self._open(stream, tag)

        # A held beat at or after the confirming beat's position belongs to
        # an earlier round, so it is dropped rather than moved into this one.
        if (held["type"], held["index"]) < (beat["type"], beat["index"]):
            self._accept([held, beat])
        else:
            self._count("CORRUPT_TAG")
            self._accept([beat])
        if resync:
            self._count("RESYNC")

    def _drop_held(self, stream):
        if stream.held is not None:
            stream.held = None
            self._count("CORRUPT_TAG")

    def _new_round(self, stream, tag, erased):
        number = len(stream.rounds)
        overflow = bool(self.overflow and self.overflow(stream.number,
                                                        number))
        cfg = self.config
        round_ = Round(number=number, tag=tag, erased=erased or overflow,
                       overflow=overflow, stamp=self.now)
        round_.llr = [np.zeros(cfg.n + cfg.m[p], dtype=np.int64)
                      for p in (0, 1)]
        stream.rounds.append(round_)
        self.rounds_entered += 1
        if overflow:
            self._count("OVERFLOW")
        if erased:
            self._close(round_)
        return round_

    def _open(self, stream, tag):
        stream.tag = tag
        round_ = self._new_round(stream, tag, erased=False)
        round_.noise = self.noise_active
        return round_

    def _accept(self, beats):
        stream = self.stream
        round_ = stream.current
        cfg = self.config
        close = False
        for beat in beats:
            key = (beat["type"], beat["index"])
            if key in round_.accepted:
                self._count("DUP_BEAT")
                continue
            round_.accepted.add(key)
            stream.idle_from = self.now
            round_.stamp = self.now
            close |= beat["tlast"]
            if round_.overflow:
                continue
            ptype, index = key
            total = cfg.n + cfg.m[ptype]
            lanes = [i for i in range(8) if index + i < total]
            clip = [(beat["clip"] >> i) & 1 for i in lanes]
            leak = [(beat["leak"] >> i) & 1 for i in lanes]
            self._count("CLIPPED", sum(clip))
            self._count("LEAK", sum(leak))
            codes = np.array([(beat["tdata"] >> (16 * i)) & 0xFFFF
                              for i in lanes], dtype=np.int64)
            noise = round_.noise[ptype][index:index + len(lanes)]
            values = llr_int(wrap13(codes), noise)
            erased = np.array(clip, bool) | np.array(leak, bool)
            round_.llr[ptype][index:index + len(lanes)] = \
                np.where(erased, 0, values)
        expected = sum(-(-(cfg.n + cfg.m[p]) // 8) for p in (0, 1))
        if close or len(round_.accepted) >= expected:
            self._close(round_)

    def _close(self, round_):
        if round_.closed:
            return
        round_.closed = True
        if self.noise_wait is round_:
            self._swap_complete()
        self._schedule()

    # -------------------------------------------------------------------------
    # Windows
    # -------------------------------------------------------------------------
    def _next_window(self):
        """(first, length, commit, final) of the window that may start."""
        stream = self.stream
        cfg = self.config
        first = stream.next_first
        started = self._drain_start(stream, first)
        if stream.drain_point is not None:
            left = stream.drain_point + 1 - first
            if left > cfg.w or (left == cfg.w and started is False):
                return first, cfg.w, cfg.c, False
            if left > 0:
                return first, left, left, True
            return None
        last = first + cfg.w - 1
        if started or last >= len(stream.rounds) \
                or not stream.rounds[last].closed:
            return None
        return first, cfg.w, cfg.c, False

    def _drain_start(self, stream, first):
        if self.drain_start is None:
            return None
        return self.drain_start(stream.number, first)

    def _schedule(self):
        """Perform a pending swap and start windows while the engines idle."""
        while self.busy_until is None:
            if self.swap_pending and not self.swap_performed:
                self._perform_swap()
            stream = self.stream
            if stream is None or not self.running():
                return
            if stream.drain_point is not None \
                    and stream.drain_point + 1 == stream.next_first:
                self._drain_done(stream)
                continue
            spec = self._next_window()
            if spec is None:
                return
            self._start_window(stream, *spec)

    def _cycles(self, stream_number, window):
        if self.window_cycles is None:
            return 0
        if callable(self.window_cycles):
            return int(self.window_cycles(stream_number, window))
        return int(self.window_cycles)

    def _budget(self, stream_number, window, ptype):
        if self.budget is None:
            return None
        if callable(self.budget):
            return self.budget(stream_number, window, ptype)
        value = self.budget.get((stream_number, window),
                                self.budget.get(window)) \
            if isinstance(self.budget, dict) else self.budget
        if isinstance(value, (tuple, list)):
            return value[ptype]
        return value

    def _osd_fits(self, stream_number, window, ptype):
        value = self.osd_fits
        if value is None:
            return True
        if callable(value):
            return bool(value(stream_number, window, ptype))
        if isinstance(value, dict):
            value = value.get((stream_number, window), value.get(window, True))
        if isinstance(value, (tuple, list)):
            return bool(value[ptype])
        return bool(value)

    def _graph(self, ptype, length):
        key = (self.table_epoch, ptype, length)
        if key not in self.graphs:
            self.graphs[key] = WindowGraph(self.tables[ptype].engine, length)
        return self.graphs[key]

    def _start_window(self, stream, first, length, commit, final):
        cfg = self.config
        rounds = stream.rounds[first:first + length]
        previous = stream.rounds[first - 1] if first else None
        view = WindowView(stream=stream.number, number=stream.window,
                          first=first, length=length, commit=commit,
                          final=final, start=self.now,
                          tags=[r.tag for r in rounds],
                          erased=sum(r.erased for r in rounds))
        results = []
        for p in (0, 1):
            n, m = cfg.n, cfg.m[p]
            tables = self.tables[p]
            carry_in = stream.carry[p].copy()
            prior, detectors = window_inputs(
                [r.llr[p] for r in rounds],
                previous.llr[p] if previous else None, n, m, carry_in)
            graph = self._graph(p, length)
            result = decoder_module.decode(
                graph, prior, detectors, cfg.decode,
                budget=self._budget(stream.number, stream.window, p))
            if cfg.decode.osd:
                osd_module.post_process(
                    graph, result, detectors, commit, tables.columns,
                    fits=self._osd_fits(stream.number, stream.window, p))
            e, f, net, boundary, logical = commit_state(
                result.state, n, m, length, commit, tables.masks)
            stream.frame[p] ^= net
            stream.carry[p] = boundary
            frame_logical = ((tables.masks.astype(np.int64)
                              @ stream.frame[p].astype(np.int64)) & 1
                             ).astype(np.uint8) if len(tables.masks) \
                else np.zeros(0, np.uint8)
            results.append(dict(result=result, e=e, f=f, net=net,
                                boundary=boundary, logical=logical,
                                frame=stream.frame[p].copy(),
                                frame_logical=frame_logical,
                                carry_in=carry_in,
                                prior=prior if self.debug else None,
                                detectors=detectors.reshape(length, m)
                                if self.debug else None,
                                problems=graph.problems))
        view.types = results
        record = self._record(stream, view, results)
        stream.window += 1
        stream.next_first = first + commit
        if final:
            stream.next_first = stream.drain_point + 1
        self.in_flight = (record, view, final, stream)
        self.busy_until = self.now + self._cycles(stream.number, view.number)
        if self.busy_until <= self.now:
            self._window_done(reschedule=False)

    def _window_done(self, reschedule=True):
        record, view, final, stream = self.in_flight
        self.in_flight = None
        self.busy_until = None
        self.records.append(record)
        self.windows.append(view)
        self.windows_sent += 1
        if not all(t["result"].converged for t in view.types):
            self._count("UNCONVERGED")
        outcomes = [t["result"].osd for t in view.types
                    if t["result"].osd is not None]
        if any(o.corrected for o in outcomes):
            self._count("OSD_CORRECTED")
        if any(o.failed for o in outcomes):
            self._count("OSD_FAILED")
        self._irq(IRQ_WINDOW)
        if final and stream is self.stream:
            self._drain_done(stream)
        if reschedule:
            self._schedule()

    def _drain_done(self, stream):
        stream.drain_point = None
        self.drain_pending = False
        self._irq(IRQ_DRAIN)

    def _record(self, stream, view, results):
        cfg = self.config
        x, z = results[0]["result"], results[1]["result"]
        first_tag = view.tags[0] if view.tags else 0
        head0 = ((view.number & 0xFFFFFFFF) | (first_tag << 32)
                 | ((view.commit & 0xF) << 48) | ((view.length & 0xF) << 52)
                 | (int(view.final) << 56))
        head1 = (min(x.iterations, 255) | (min(z.iterations, 255) << 8)
                 | (min(x.restarts, 15) << 16) | (min(z.restarts, 15) << 20)
                 | ((view.erased & 0xF) << 24)
                 | (int(x.converged) << 28) | (int(z.converged) << 29)
                 | (int(not x.converged) << 30)
                 | (int(not z.converged) << 31)
                 | (int(x.budget_limited) << 32)
                 | (int(z.budget_limited) << 33))
        for p, result in enumerate((x, z)):
            if result.osd is None:
                continue
            satisfied, corrected, failed, reason = result.osd.fields
            head1 |= ((corrected << (HDR1_OSD_CORRECTED_LSB + p))
                      | (failed << (HDR1_OSD_FAILED_LSB + p))
                      | (reason << (HDR1_OSD_REASON_LSB + 2 * p))
                      | (satisfied << (HDR1_SWEEP_SATISFIED_LSB + p)))
        nx = -(-cfg.n // 64)
        beats = [head0, head1]
        beats += pack_bits(results[0]["net"], nx)
        beats += pack_bits(results[1]["net"], nx)
        beats += pack_bits(results[0]["boundary"], -(-cfg.m[0] // 64))
        beats += pack_bits(results[1]["boundary"], -(-cfg.m[1] // 64))
        beats += pack_bits(results[0]["logical"], 1)
        beats += pack_bits(results[1]["logical"], 1)
        beats += pack_bits(results[0]["frame_logical"], 1)
        beats += pack_bits(results[1]["frame_logical"], 1)
        return beats

    # -------------------------------------------------------------------------
    # Swap
    # -------------------------------------------------------------------------
    def _geometry_ok(self):
        sizes = self.sizes
        cfg = Config.from_registers(self.regs)
        shadow = self.copies[1 - self.active]
        if not 1 <= cfg.n <= sizes.N_MAX:
            return False
        if not 2 <= cfg.w <= sizes.W_MAX or not 1 <= cfg.c <= cfg.w - 1:
            return False
        if cfg.w + cfg.c > 23:
            return False
        for p in (0, 1):
            if cfg.m[p] > sizes.M_MAX or cfg.k[p] > sizes.K_MAX:
                return False
            if not 1 <= cfg.g[p] <= sizes.G_MAX:
                return False
            total = 0
            for g in range(cfg.g[p]):
                word = shadow[(p, TAB_GROUP)][g]
                rows, slots = word & 0x3F, (word >> 8) & 0x7
                if not 1 <= rows <= sizes.NCP or not 2 <= slots <= 5:
                    return False
                total += slots
            if cfg.w * total > sizes.MSG_WORDS:
                return False
        return True

    def _perform_swap(self):
        staged = Config.from_registers(self.regs)
        reason = 0
        if self.crc != self.regs[REG_CRC_EXPECT]:
            reason = REFUSE_CRC
        elif not self._geometry_ok():
            reason = REFUSE_GEOMETRY
        elif self.tables_valid and not self.flush and (
                staged.n != self.config.n or staged.m != self.config.m
                or staged.k != self.config.k):
            reason = REFUSE_CHANGE
        elif staged.decode.osd and max(staged.colw) > \
                osd_module.COL_CHECKS_MAX:
            reason = REFUSE_OSD
        self.crc = 0
        if reason:
            if reason == REFUSE_CRC:
                self._count("CRC")
            self._count("SWAP_REFUSE")
            self.swap_refused = True
            self.refusal = reason
            self.swap_pending = False
            return
        self.active = 1 - self.active
        self.tables_valid = True
        self.swap_refused = False
        self.table_epoch += 1
        self.config = staged
        words = self.copies[self.active]
        self.tables = [decode_tables(words, p, staged, self.sizes)
                       for p in (0, 1)]
        self.noise_active = tuple(t.noise for t in self.tables)
        self.swap_performed = True
        stream = self.stream
        if stream and stream.current and not stream.current.closed:
            self.noise_wait = stream.current
        else:
            self._swap_complete()
        self._update_running()

    def _swap_complete(self):
        self.noise_wait = None
        self.swap_pending = False
        self.swap_performed = False
        self._irq(IRQ_SWAP_DONE)

    # -------------------------------------------------------------------------
    # Table port
    # -------------------------------------------------------------------------
    def _table_decode(self, addr):
        copy = (addr >> 19) & 1
        ptype = (addr >> 18) & 1
        select = (addr >> 15) & 7
        index = (addr >> 3) & 0xFFF
        if select >= TAB_COUNT or index >= self.sizes.table_words(select):
            return None
        return copy, ptype, select, index

    def _table_write(self, txn):
        beats = list(txn.beats)
        responses = []
        if txn.burst != INCR or txn.size != 3 or txn.addr & 7:
            responses = [SLVERR] * len(beats)
        else:
            for i, (data, strobe) in enumerate(beats):
                addr = (txn.addr + 8 * i) & 0xFFFFF
                responses.append(self._table_beat(addr, data, strobe))
        self._count("TABLE_WRITE", sum(r != OKAY for r in responses))
        worst = max(responses, key=RESP_RANK.get, default=OKAY)
        self.table_responses.append((txn.cycle, txn.ident, worst, responses))

    def _table_beat(self, addr, data, strobe):
        where = self._table_decode(addr)
        if where is None:
            return DECERR
        copy, ptype, select, index = where
        if copy == 1 or self.swap_pending:
            return SLVERR
        words = self.copies[1 - self.active][(ptype, select)]
        mask = 0
        for byte in range(8):
            if (strobe >> byte) & 1:
                mask |= 0xFF << (8 * byte)
        value = (words[index] & ~mask) | (data & mask)
        if select == TAB_NOISE:
            for entry in range(4):
                if (mask >> (16 * entry)) & 0xFFFF:
                    raw = (value >> (16 * entry)) & 0xFFFF
                    fitted = clamp_noise(raw)
                    if fitted != raw:
                        self._count("CLAMPED")
                        value = (value & ~(0xFFFF << (16 * entry))) \
                            | (fitted << (16 * entry))
        words[index] = value & 0xFFFFFFFFFFFFFFFF
        payload = addr.to_bytes(4, "little") + (data & mask).to_bytes(
            8, "little")
        self.crc = zlib.crc32(payload, self.crc) & 0xFFFFFFFF
        return OKAY

    def _table_read(self, txn):
        where = self._table_decode(txn.addr)
        if where is None:
            self.table_reads.append((txn.cycle, txn.addr, 0, DECERR))
            return
        copy, ptype, select, index = where
        physical = self.active if copy else 1 - self.active
        value = self.copies[physical][(ptype, select)][index]
        self.table_reads.append((txn.cycle, txn.addr, value, OKAY))

    # -------------------------------------------------------------------------
    # Register port
    # -------------------------------------------------------------------------
    @staticmethod
    def mapped(addr):
        if addr % 4:
            return False
        return addr <= REG_ITER_LEN or (
            addr >= REG_COUNTER0
            and (addr - REG_COUNTER0) // 4 in FAULT.values())

    def read(self, addr):
        """(value, response) of a register read; None where not modelled."""
        if not self.mapped(addr):
            return 0, DECERR
        if addr == REG_ID:
            return ID_VALUE, OKAY
        if addr == REG_VERSION:
            return VERSION_VALUE, OKAY
        if addr == REG_CTRL:
            return (int(self.enable) | (int(self.flush) << 1)
                    | (int(self.drain_pending) << 2)
                    | (int(self.swap_pending) << 3)), OKAY
        if addr == REG_STATUS:
            return self.status_word(), OKAY
        if addr == REG_IRQ_STATUS:
            return self.irq_status, OKAY
        if addr == REG_CRC_VALUE:
            return self.crc, OKAY
        if addr == REG_WINDOWS:
            return self.windows_sent & 0xFFFFFFFF, OKAY
        if addr == REG_ROUNDS:
            return self.rounds_entered & 0xFFFFFFFF, OKAY
        if addr in (REG_LATENCY_MAX, REG_ITER_LEN):
            return None, OKAY
        if addr >= REG_COUNTER0:
            return self.counters[(addr - REG_COUNTER0) // 4], OKAY
        return self.regs[addr], OKAY

    def status_word(self):
        """STATUS with the fields the model knows; BUSY and levels read 0."""
        return (int(self.tables_valid) | (int(self.swap_pending) << 1)
                | (int(self.swap_refused) << 2) | ((self.refusal & 7) << 3)
                | (int(self.drain_pending) << 6)
                | (int(self.noise_wait is not None) << 21))

    def status(self):
        return {"tables_valid": self.tables_valid,
                "swap_pending": self.swap_pending,
                "swap_refused": self.swap_refused,
                "refusal": self.refusal,
                "drain_pending": self.drain_pending,
                "noise_pending": self.noise_wait is not None}

    @property
    def irq(self):
        return bool(self.irq_status & self.regs[REG_IRQ_ENABLE])

    def _reg_write(self, txn):
        addr = txn.addr
        if not self.mapped(addr):
            self.reg_responses.append((txn.cycle, addr, DECERR))
            return
        self.reg_responses.append((txn.cycle, addr, OKAY))
        mask = 0
        for byte in range(4):
            if (txn.strobe >> byte) & 1:
                mask |= 0xFF << (8 * byte)
        data = txn.data & mask
        if addr in READ_ONLY:
            return
        if addr >= REG_COUNTER0:
            if mask:
                i = (addr - REG_COUNTER0) // 4
                self.counters[i] = self.counter_fresh[i] \
                    if self.counter_cycle[i] == self.now else 0
            return
        if addr == REG_LATENCY_MAX:
            return
        if addr == REG_IRQ_STATUS:
            for bit in range(IRQ_NUM):
                if (data >> bit) & 1 and self.irq_cycle[bit] != self.now:
                    self.irq_status &= ~(1 << bit)
            return
        if addr == REG_CTRL:
            if mask & 0xFF:
                self._ctrl(data & 0xFF)
            return
        if addr == REG_CFG_RATE and self.stream is not None:
            self._tokens(self.stream)
        field_mask, _ = RW_REGISTERS[addr]
        self.regs[addr] = ((self.regs[addr] & ~mask) | data) & field_mask

    def _ctrl(self, value):
        was_running = self.running()
        self.enable = bool(value & 1)
        self.flush = bool(value & 2)
        if self.stream is not None and not self.running():
            self._stop_stream()
        if value & 0x10:
            self.crc = 0
        if value & 0x08 and not self.swap_pending:
            self.swap_pending = True
            self.swap_performed = False
            self._schedule()
        if value & 0x04 and was_running and self.running() \
                and not self.drain_pending and self.stream is not None:
            self._request_drain()
        self._update_running()

    def _request_drain(self):
        stream = self.stream
        self.drain_pending = True
        stream.drain_cycle = self.now
        stream.drain_point = len(stream.rounds) - 1
        current = stream.current
        if current is not None and not current.closed:
            self._close(current)
        else:
            self._schedule()
