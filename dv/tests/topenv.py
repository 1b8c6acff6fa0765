# =============================================================================
# topenv.py : top-level test helpers, scripts, model replay and checks
# =============================================================================
"""Helpers shared by the tol_top tests.

A run writes a host script and a stimulus file, simulates ``tb_top`` and
parses the port log. The log holds every transfer with the cycle of its
handshake, so the model is driven by what the ports really did. The model
is then replayed on those transactions and its records, register reads and
responses are compared with the design's. Latency is measured per window
from the model's close stamps and the cycles of the record beats.
"""

from __future__ import annotations

import fcntl
import functools
import json
import os
import re
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from contextlib import contextmanager
from dataclasses import dataclass, field
from pathlib import Path

import galois
import numpy as np

import vsim

sys.path.insert(0, str(vsim.ROOT / "dv" / "model"))

from tolmodel import bitexact as bx  # noqa: E402
from tolmodel import codes, compiler, decoder, gf2, image, stim  # noqa: E402

# =============================================================================
# Constants
# =============================================================================

BUILD_NAME = "top"
RUNS = vsim.BUILD / os.environ.get("TOL_BUILD_PREFIX", "") / BUILD_NAME / "runs"
REPORT = vsim.BUILD / os.environ.get("TOL_BUILD_PREFIX", "") / BUILD_NAME / "report.txt"

BOUND = 4608
PERIOD = 768
START = 32
ITER_CYCLES = 144
RING_ROUNDS = 24

# Wall-clock limit of a simulation. The cycle watchdog ends a hung run, so
# the limit only has to allow the slowest simulation speed seen on a loaded
# machine (about 100 cycles per second).
SIM_SECONDS_MIN = 1800
SIM_CYCLES_PER_SECOND_MIN = 50

# Drain split figures at the ports, interface section 5.3
SPLIT_AFTER_CLOSE = 1        # Q <= C + 1 gives the final window
SPLIT_BEFORE_READOUT = 47    # Q <= L - 47 gives the final window
SPLIT_CLOSE_MARGIN = 34      # Q >= C + 34 ...
SPLIT_ENGINES_FREE = 16      # ... and Q >= E - 16 give an ordinary window
SPLIT_REQUEST_TRAVEL = 17 + 32

CTRL_ENABLE, CTRL_FLUSH, CTRL_DRAIN, CTRL_SWAP, CTRL_CRC_CLEAR = 1, 2, 4, 8, 16
ALGO_FLOODING = 2
ALGO_OSD = 4

OKAY, SLVERR, DECERR = bx.OKAY, bx.SLVERR, bx.DECERR

# STATUS fields the model holds: everything except BUSY, RING_LEVEL and BACKLOG
STATUS_MODELLED = 0x0020007F

FINAL_READS = ([bx.REG_CTRL, bx.REG_STATUS, bx.REG_IRQ_STATUS, bx.REG_IRQ_ENABLE,
                bx.REG_CRC_VALUE, bx.REG_WINDOWS, bx.REG_ROUNDS,
                bx.REG_LATENCY_MAX, bx.REG_ITER_LEN]
               + [bx.REG_COUNTER0 + 4 * i for i in range(len(bx.FAULTS))])

ALL_REGISTERS = ([bx.REG_ID, bx.REG_VERSION, bx.REG_CTRL, bx.REG_STATUS,
                  bx.REG_IRQ_STATUS, bx.REG_IRQ_ENABLE, bx.REG_CRC_EXPECT,
                  bx.REG_CRC_VALUE, bx.REG_CODE_N, bx.REG_CODE_X, bx.REG_CODE_Z,
                  bx.REG_CFG_WINDOW, bx.REG_CFG_ALGO, bx.REG_CFG_ITER,
                  bx.REG_CFG_LATENCY, bx.REG_CFG_BUDGET, bx.REG_CFG_COST,
                  bx.REG_CFG_INGEST, bx.REG_CFG_RATE, bx.REG_WINDOWS,
                  bx.REG_ROUNDS, bx.REG_LATENCY_MAX, bx.REG_ITER_LEN]
                 + [bx.REG_COUNTER0 + 4 * i for i in range(len(bx.FAULTS))])

REGISTER_NAMES = {value: name[4:] for name, value in vars(bx).items()
                  if name.startswith("REG_") and isinstance(value, int)}
for _i, _name in enumerate(bx.FAULTS):
    REGISTER_NAMES[bx.REG_COUNTER0 + 4 * _i] = f"COUNTER_{_name}"


def register_name(addr):
    return REGISTER_NAMES.get(addr, f"0x{addr:03X}")


# =============================================================================
# Build
# =============================================================================

def build_top():
    """Verilate tb_top over rtl/tol_top.f into build/top; return the binary."""
    sources = vsim.testbench_sources("tol_top", "tb_top")
    missing = [s for s in sources if not Path(s).exists()]
    if missing:
        raise FileNotFoundError("tol_top sources missing: "
                                + ", ".join(Path(s).name for s in missing))
    jobs = os.environ.get("TOL_BUILD_JOBS", str(min(8, os.cpu_count() or 1)))
    REPORT.unlink(missing_ok=True)
    started = time.time()
    binary = vsim.build("tb_top", sources, BUILD_NAME, extra=["-j", jobs])
    note(f"build of tb_top took {time.time() - started:.0f} s")
    return binary


def note(text):
    """Append one line to the run report and echo it."""
    REPORT.parent.mkdir(parents=True, exist_ok=True)
    with open(REPORT, "a") as handle:
        handle.write(text + "\n")
    print(text)


# =============================================================================
# Codes, tables and images
# =============================================================================

@functools.lru_cache(maxsize=None)
def code_of(name):
    return codes.get(name)


@functools.lru_cache(maxsize=None)
def tables_of(name, w=12, c=6):
    return compiler.compile_pair(code_of(name), w=w, c=c)


@dataclass
class Image:
    """Table writes and the registers that go with them."""

    code: str
    w: int
    c: int
    sigma: float
    writes: list
    registers: list
    crc: int

    @property
    def tables(self):
        return tables_of(self.code, self.w, self.c)


def make_image(name="gross", w=12, c=6, sigma=0.30, extra=()):
    """Image of a registered code, with extra staged registers appended."""
    return image_of(code_of(name), tables_of(name, w, c), w, c, sigma, extra)


def image_of(code, tables, w=12, c=6, sigma=0.30, extra=()):
    """Image of a code object and its compiled (X, Z) tables."""
    tx, tz = tables
    sigmas = [stim.sigma_array(code, p, sigma, sigma) for p in (0, 1)]
    writes = image.build_image(tx, tz, sigmas[0], sigmas[1])
    crc = image.crc_of(writes)
    registers = image.register_values(tx, tz, crc=crc) + list(extra)
    return Image(code.name, w, c, sigma, writes, registers, crc)


def stream(name, rounds, seed, sigma=0.30, start=START, **options):
    """Stimulus of a registered code; cycles count from the digitizer start."""
    return stim.generate(code_of(name), rounds, seed, sigma_x=sigma,
                         sigma_z=sigma, start_cycle=start, **options)


def shifted(beats, offset):
    return [stim.Beat(b.cycle + offset, b.tdata, b.tuser, b.tlast) for b in beats]


# =============================================================================
# Host script
# =============================================================================

class Script:
    """Host command list for tb_top (see the command table in tb_top.sv)."""

    def __init__(self):
        self.lines = []
        self.cycles = 0
        self.go_at = 0

    def add(self, line, cycles=4):
        self.lines.append(line)
        self.cycles += cycles
        return self

    def reg(self, addr, value):
        return self.add(f"R {addr:03x} {value & 0xFFFFFFFF:08x}")

    def reg_resp(self, addr, value, strobe, resp):
        return self.add(f"S {addr:03x} {value & 0xFFFFFFFF:08x} {strobe:x} {resp:x}")

    def check(self, addr, value, mask=0xFFFFFFFF):
        return self.add(f"Q {addr:03x} {value & mask:08x} {mask:08x}")

    def read(self, addr):
        return self.add(f"L {addr:03x}")

    def peek(self, addr):
        """Read logged for the test itself, not compared with the model."""
        return self.check(addr, 0, 0)

    def poll(self, addr, mask, value):
        return self.add(f"P {addr:03x} {mask:08x} {value:08x}", 64)

    def table(self, addr, data, strobe=0xFF):
        return self.add(f"T {addr:05x} {data:016x} {strobe:02x}", 2)

    def table_write(self, addr, data, strobe, resp):
        return self.add(f"X {addr:05x} {data:016x} {strobe:02x} {resp:x}", 8)

    def table_burst_kind(self, addr, data, strobe, burst, size, resp):
        return self.add(f"M {addr:05x} {data:016x} {strobe:02x} {burst:x} {size:x} {resp:x}", 8)

    def table_check(self, addr, data, resp=OKAY):
        return self.add(f"Y {addr:05x} {data:016x} {resp:x}", 8)

    def table_read(self, addr):
        return self.add(f"Z {addr:05x}", 8)

    def wait(self, cycles):
        return self.add(f"W {int(cycles)}", int(cycles))

    def until(self, cycle):
        self.cycles = max(self.cycles, self.go_at + int(cycle))
        return self.add(f"U {int(cycle)}", 0)

    def go(self):
        self.go_at = self.cycles
        return self.add("G", 1)

    def end_stream(self):
        return self.add("E", 0)

    def records(self, count):
        return self.add(f"N {int(count)}", 0)

    def reset(self, cycles):
        return self.add(f"K {int(cycles)}", int(cycles))

    def reset_in_burst(self, addr, beats, after, cycles):
        """AXI4 burst of (data, strobe) beats cut after some cycles by a reset."""
        words = " ".join(f"{data:016x} {strobe:02x}" for data, strobe in beats)
        return self.add(f"KB {int(after)} {int(cycles)} {addr:05x} {len(beats)} {words}",
                        int(after) + int(cycles))

    def first_beat(self, beat):
        """Input beat in the first cycle after the next reset."""
        return self.add(f"A {beat.tdata:032x} {beat.tuser:012x} {int(beat.tlast)}", 0)

    def irq(self, level):
        return self.add(f"I {int(level)}", 0)

    def backpressure(self, percent):
        return self.add(f"B {int(percent)}", 0)

    def backpressure_at(self, cycle, percent):
        """Backpressure from a cycle after the digitizer start, placed in order."""
        return self.add(f"V {int(cycle)} {int(percent)}", 0)

    def stage(self, img):
        """Write an image and its registers into the shadow, no swap."""
        for address, data, strobe in img.writes:
            self.table(address, data, strobe)
        for address, value in img.registers:
            self.reg(address, value)
        return self

    def load(self, img, ctrl=0, poll=True):
        """Write an image and its registers, request the swap, wait for it."""
        self.stage(img)
        self.reg(bx.REG_CTRL, ctrl | CTRL_SWAP)
        if poll:
            self.poll(bx.REG_CTRL, CTRL_SWAP, 0)
            self.read(bx.REG_STATUS)
        return self

    def start(self, img, ctrl=CTRL_ENABLE):
        """Load, enable and start the digitizer."""
        self.load(img)
        self.reg(bx.REG_CTRL, ctrl)
        return self.go()

    def drain(self, at=None):
        if at is not None:
            self.until(at)
        self.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
        return self

    def finish(self, drain=True, settle=None):
        """End of the stream, drain, settle time and final reads.

        A drain completes once the final record has left, so only a short
        settle follows it. Without a drain the windows get BOUND cycles.
        """
        self.end_stream()
        self.wait(64)
        if drain:
            self.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
            self.poll(bx.REG_CTRL, CTRL_DRAIN, 0)
        self.wait(settle if settle is not None else (64 if drain else BOUND + 1000))
        for addr in FINAL_READS:
            self.read(addr)
        return self

    def write(self, path):
        Path(path).write_text("\n".join(self.lines) + "\n")


# =============================================================================
# Port log
# =============================================================================

@dataclass
class TableBurst:
    cycle: int
    addr: int
    length: int
    size: int
    burst: int
    ident: int
    resp: int
    beats: list = field(default_factory=list)


@dataclass
class Log:
    go: int = None
    beats: list = field(default_factory=list)
    reg_writes: list = field(default_factory=list)
    reg_reads: list = field(default_factory=list)
    logged: list = field(default_factory=list)
    table_writes: list = field(default_factory=list)
    table_reads: list = field(default_factory=list)
    outputs: list = field(default_factory=list)
    offers: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    runs: list = field(default_factory=list)
    irq: list = field(default_factory=list)
    heads: list = field(default_factory=list)
    done: dict = None
    watchdog: bool = False
    unparsed: list = field(default_factory=list)


# Tokens of every line tb_top writes, tag included
LINE_FIELDS = {"B": 5, "O": 4, "OF": 2, "RW": 6, "RR": 5, "L": 5, "Q": 5, "TW": 8, "TB": 4,
               "TR": 11, "RST": 2, "RUN": 2, "IRQ": 3, "G": 2, "X": 3, "Y": 4, "I": 3,
               "DONE": 8, "WATCHDOG": 2, "H": 3}
HEX_FIELD = re.compile(r"[0-9a-f]+")


def parse_log(path):
    """Parse the tb_top output file, stopping at the first line not understood.

    A line with a byte outside printable ASCII, an unknown tag, a wrong
    field count or a bad number ends the parse there, and no later line is
    read, so a damaged log can never be compared in part. The line goes to
    ``unparsed``, and the log then has no DONE.
    """
    log = Log()
    burst = None
    data = Path(path).read_bytes()
    lines = data.split(b"\n")
    if lines and lines[-1] == b"":
        lines.pop()
    for number, raw in enumerate(lines, 1):
        line = raw.decode("latin-1")
        f = line.split(" ")
        tag = f[0]
        try:
            if not raw or any(byte < 0x20 or byte > 0x7E for byte in raw):
                raise ValueError("byte outside printable ASCII")
            if log.done is not None:
                raise ValueError("line after DONE")
            if LINE_FIELDS.get(tag) != len(f):
                raise ValueError("unknown tag or wrong field count")
            numbers = f[1::2] if tag == "DONE" else f[1:]
            if not all(HEX_FIELD.fullmatch(value) for value in numbers):
                raise ValueError("bad number")
            if number == len(lines) and not data.endswith(b"\n"):
                raise ValueError("last line without its newline")
            if tag == "B":
                log.beats.append((int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4])))
            elif tag == "O":
                log.outputs.append((int(f[1]), int(f[2], 16), int(f[3])))
            elif tag == "OF":
                log.offers.append(int(f[1]))
            elif tag == "RW":
                log.reg_writes.append((int(f[1]), int(f[2], 16), int(f[3], 16),
                                       int(f[4], 16), int(f[5])))
            elif tag == "RR":
                log.reg_reads.append((int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4])))
            elif tag in ("L", "Q"):
                log.logged.append((int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4]),
                                   tag))
            elif tag == "TW":
                burst = TableBurst(int(f[1]), int(f[2], 16), int(f[3]), int(f[4]),
                                   int(f[5]), int(f[6], 16), int(f[7]))
                log.table_writes.append(burst)
            elif tag == "TB":
                burst.beats.append((int(f[1]), int(f[2], 16), int(f[3], 16)))
            elif tag == "TR":
                log.table_reads.append(dict(cycle=int(f[1]), addr=int(f[2], 16),
                                            length=int(f[3]), size=int(f[4]),
                                            burst=int(f[5]), data=int(f[7], 16),
                                            resp=int(f[8]), last=int(f[9])))
            elif tag == "RST":
                log.resets.append(int(f[1]))
            elif tag == "RUN":
                log.runs.append(int(f[1]))
            elif tag == "IRQ":
                log.irq.append((int(f[1]), int(f[2])))
            elif tag == "H":
                log.heads.append((int(f[1]), int(f[2])))
            elif tag == "G":
                log.go = int(f[1])
            elif tag in ("X", "Y", "I"):
                pass
            elif tag == "DONE":
                if f[2::2] != ["errors", "records", "lost"]:
                    raise ValueError("DONE fields")
                log.done = dict(cycle=int(f[1]), errors=int(f[3]), records=int(f[5]),
                                lost=int(f[7]))
            elif tag == "WATCHDOG":
                log.watchdog = True
        except (IndexError, ValueError, AttributeError) as error:
            log.unparsed.append(f"{number}: {line[:160]!r} ({error})")
            log.done = None
            break
    return log


# =============================================================================
# Model
# =============================================================================

class TopModel(bx.BlockModel):
    """BlockModel that also keeps what the latency and table checks need.

    The window start keeps the close stamp of the window's last round and
    the drain request cycle. With ``timed`` set a window holds the engines
    for ITER_CYCLES per iteration of its longer engine, which puts a
    pending swap or a flush on the same side of a window as in the design.
    Table words written since reset are tracked per physical copy, because
    the design's RAM holds unknown values where the model reads 0.

    ``swap_ends`` lists cycles by which the design had ended a pending swap
    (swap_ends()). The design performs a swap once a window's readout has
    ended, which can be before its record offers its first beat, so a model
    that holds its window until that beat performs the swap at the first of
    these cycles instead.
    """

    def __init__(self, params=None, budget=None, timed=False, overflow=None,
                 drain_start=None, osd_fits=None, swap_ends=()):
        self.timed = timed
        self.swap_ends = sorted(swap_ends)
        self.swap_end_index = 0
        super().__init__(params, budget=budget, overflow=overflow,
                         drain_start=drain_start, osd_fits=osd_fits)

    def apply(self, txn):
        while self.swap_end_index < len(self.swap_ends) \
                and self.swap_ends[self.swap_end_index] <= txn.cycle:
            cycle = self.swap_ends[self.swap_end_index]
            self.swap_end_index += 1
            if cycle < self.now:
                continue
            self._advance(cycle)
            self.now = cycle
            if self.swap_pending and not self.swap_performed and self.busy_until is not None:
                self._perform_swap()
        super().apply(txn)

    def reset(self):
        super().reset()
        self.all_streams = []
        self.written = set()
        self.read_known = []
        self.last_iterations = 0
        self.drains = []
        self.started = []

    def _request_drain(self):
        stream = self.stream
        open_round = stream.current is not None and not stream.current.closed
        self.drains.append((stream.number, self.now, len(stream.rounds) - 1, open_round))
        super()._request_drain()

    def _close(self, round_):
        # A round closed by its own beat carries that beat's cycle as its
        # stamp. A timeout closes later and an erased round has no beat.
        if not round_.closed:
            round_.closed_at = self.now
            round_.closing_beat = (self.now if round_.accepted and round_.stamp == self.now
                                   else None)
        super()._close(round_)

    def _start_stream(self, start):
        super()._start_stream(start)
        self.all_streams.append(self.stream)

    def _start_window(self, stream, first, length, commit, final):
        stamp = stream.rounds[first + length - 1].stamp
        drain = stream.drain_cycle
        super()._start_window(stream, first, length, commit, final)
        view = self.in_flight[1] if self.in_flight else self.windows[-1]
        view.stamp = stamp
        view.drain_cycle = drain if final else None
        view.last_round = first + length - 1
        view.config = self.config
        self.started.append(view)

    def _record(self, stream, view, results):
        self.last_iterations = max(t["result"].iterations for t in results)
        return super()._record(stream, view, results)

    def _cycles(self, stream_number, window):
        if not self.timed:
            return 0
        return ITER_CYCLES * self.last_iterations + 64

    def _table_beat(self, addr, data, strobe):
        response = super()._table_beat(addr, data, strobe)
        if response == OKAY:
            where = self._table_decode(addr)
            self.written.add((1 - self.active,) + where[1:])
        return response

    def _table_read(self, txn):
        super()._table_read(txn)
        where = self._table_decode(txn.addr)
        known = False
        if where is not None:
            copy, ptype, select, index = where
            physical = self.active if copy else 1 - self.active
            known = (physical, ptype, select, index) in self.written
        self.read_known.append(known)


def swap_ends(log, span):
    """Cycles of CTRL reads that show a pending swap ended.

    Each is a read with SWAP clear whose previous CTRL read in the span had
    it set, so the design's swap point came before it.
    """
    ends, pending = [], False
    for cycle, addr, data, resp in log.reg_reads:
        if addr != bx.REG_CTRL or resp != OKAY or not inside(cycle, span):
            continue
        if pending and not data & CTRL_SWAP:
            ends.append(cycle)
        pending = bool(data & CTRL_SWAP)
    return ends


def segments(log):
    """Split the log at resets: a list of (start, end) cycle ranges."""
    bounds = []
    starts = list(log.runs)
    for i, start in enumerate(starts):
        later = [r for r in log.resets if r > start]
        end = later[0] if later else None
        bounds.append((start, end))
    return bounds


def inside(cycle, span):
    start, end = span
    return cycle >= start and (end is None or cycle < end)


def transactions(log, span):
    """Model transactions of the log within one reset segment."""
    txns = []
    for cycle, tdata, tuser, tlast in log.beats:
        if inside(cycle, span):
            txns.append(bx.StreamBeat(cycle, tdata, tuser, tlast))
    for cycle, addr, data, strobe, _ in log.reg_writes:
        if inside(cycle, span):
            txns.append(bx.RegWrite(cycle, addr, data, strobe))
    for cycle, addr, _, _ in log.reg_reads:
        if inside(cycle, span):
            txns.append(bx.RegRead(cycle, addr))
    for burst in log.table_writes:
        if not inside(burst.cycle, span):
            continue
        if burst.burst == bx.INCR and burst.size == 3 and burst.addr % 8 == 0:
            for i, (cycle, data, strobe) in enumerate(burst.beats):
                txns.append(bx.TableWrite(cycle, (burst.addr + 8 * i) & 0xFFFFF,
                                          [(data, strobe)], ident=id(burst)))
        else:
            txns.append(bx.TableWrite(burst.beats[0][0], burst.addr,
                                      [(d, s) for _, d, s in burst.beats],
                                      burst=burst.burst, size=burst.size,
                                      ident=id(burst)))
    for read in log.table_reads:
        if inside(read["cycle"], span):
            txns.append(bx.TableRead(read["cycle"], read["addr"]))
    return txns


# =============================================================================
# Records
# =============================================================================

@dataclass
class Record:
    beats: list
    first: int
    last: int
    complete: bool


def records_in(log, span):
    """Records of one segment; a record cut by a reset is left incomplete."""
    out, beats, first = [], [], None
    for cycle, data, last in log.outputs:
        if not inside(cycle, span):
            continue
        if not beats:
            first = cycle
        beats.append(data)
        if last:
            out.append(Record(beats, first, cycle, True))
            beats = []
    if beats:
        out.append(Record(beats, first, None, False))
    return out


def sections(n, m_x, m_z):
    nx = -(-n // 64)
    parts = [("header 0", 1), ("header 1", 1), ("X net", nx), ("Z net", nx),
             ("X boundary", -(-m_x // 64)), ("Z boundary", -(-m_z // 64)),
             ("X logical", 1), ("Z logical", 1), ("X frame", 1), ("Z frame", 1)]
    names = []
    for name, count in parts:
        names += [name if count == 1 else f"{name} word {i}" for i in range(count)]
    return names


def header(beats):
    h0 = beats[0] if beats else 0
    h1 = beats[1] if len(beats) > 1 else 0
    return dict(window=h0 & 0xFFFFFFFF, tag=(h0 >> 32) & 0xFFFF,
                commit=(h0 >> 48) & 0xF, length=(h0 >> 52) & 0xF,
                final=(h0 >> 56) & 1, iter_x=h1 & 0xFF, iter_z=(h1 >> 8) & 0xFF,
                restart_x=(h1 >> 16) & 0xF, restart_z=(h1 >> 20) & 0xF,
                erased=(h1 >> 24) & 0xF, conv_x=(h1 >> 28) & 1,
                conv_z=(h1 >> 29) & 1, unconv_x=(h1 >> 30) & 1,
                unconv_z=(h1 >> 31) & 1, budget_x=(h1 >> 32) & 1,
                budget_z=(h1 >> 33) & 1, osd_corr_x=(h1 >> 34) & 1,
                osd_corr_z=(h1 >> 35) & 1, osd_fail_x=(h1 >> 36) & 1,
                osd_fail_z=(h1 >> 37) & 1, osd_reason_x=(h1 >> 38) & 3,
                osd_reason_z=(h1 >> 40) & 3, sweep_sat_x=(h1 >> 42) & 1,
                sweep_sat_z=(h1 >> 43) & 1)


def osd_ran(h, ptype):
    """True when the record shows that OSD ran for type ptype."""
    name = "xz"[ptype]
    return bool(h[f"osd_corr_{name}"] or h[f"osd_fail_{name}"] or h[f"sweep_sat_{name}"])


def header_text(beats):
    h = header(beats)
    return (f"window {h['window']} tag {h['tag']} L {h['length']} C {h['commit']}"
            f" final {h['final']} iter {h['iter_x']}/{h['iter_z']}"
            f" restarts {h['restart_x']}/{h['restart_z']} erased {h['erased']}"
            f" conv {h['conv_x']}{h['conv_z']} unconv {h['unconv_x']}{h['unconv_z']}"
            f" budget {h['budget_x']}{h['budget_z']}"
            + (f" osd corrected {h['osd_corr_x']}{h['osd_corr_z']} failed "
               f"{h['osd_fail_x']}{h['osd_fail_z']} reason {h['osd_reason_x']}"
               f"{h['osd_reason_z']} satisfied {h['sweep_sat_x']}{h['sweep_sat_z']}"
               if osd_ran(h, 0) or osd_ran(h, 1) else ""))


# =============================================================================
# Run and compare
# =============================================================================

@dataclass
class Outcome:
    name: str
    log: Log
    models: list
    failures: list = field(default_factory=list)
    latencies: list = field(default_factory=list)
    matched: list = field(default_factory=list)
    drains: list = field(default_factory=list)
    budget_limited: int = 0
    sim_seconds: float = 0.0
    model_seconds: float = 0.0

    def fail(self, text):
        self.failures.append(text)

    def reads(self, addr):
        return [entry for entry in self.log.logged if entry[1] == addr]

    def last_read(self, addr):
        found = self.reads(addr)
        if not found:
            raise AssertionError(f"{self.name}: no logged read of {register_name(addr)}")
        return found[-1][2]

    def summary(self):
        lat = [entry[2] for entry in self.latencies]
        text = (f"{self.name}: {len(self.matched)} records, {self.budget_limited} "
                f"budget-limited, {len(self.failures)} failures, sim {self.sim_seconds:.1f} s"
                f" ({self.log.done['cycle'] if self.log.done else '?'} cycles), model "
                f"{self.model_seconds:.1f} s")
        if lat:
            text += (f", latency min {min(lat)} mean {np.mean(lat):.0f} max {max(lat)}"
                     f" cycles over {len(lat)} windows")
        return text

    def report(self, limit=25):
        lines = [self.summary()] + self.failures[:limit]
        if len(self.failures) > limit:
            lines.append(f"... {len(self.failures) - limit} more")
        return "\n".join(lines)


def wall_limit(max_cycles):
    return max(SIM_SECONDS_MIN, max_cycles // SIM_CYCLES_PER_SECOND_MIN)


def simulate(binary, name, script, beats=(), bp=0, seed=1, max_cycles=None,
             timeout=None):
    """Run tb_top on a script and beats; return (log, seconds)."""
    folder = RUNS / name
    with run_folder(folder):
        return _simulate(binary, folder, script, beats, bp, seed, max_cycles, timeout)


@contextmanager
def run_folder(folder):
    """Hold the run folder of one plan name for one run at a time.

    Every run of a plan name writes the same host, stimulus and output
    files. A second run started while the first still writes, from another
    batch or pytest worker, would truncate the output under the first
    simulator, which then leaves NUL bytes where the second has not yet
    written, so the second waits here.
    """
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "run.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        yield folder


def _simulate(binary, folder, script, beats, bp, seed, max_cycles, timeout):
    host_path = folder / "host.txt"
    stim_path = folder / "stim.txt"
    out_path = folder / "out.txt"
    script.write(host_path)
    stim.write_stim_file(stim_path, list(beats))
    last = max((b.cycle for b in beats), default=0)
    if max_cycles is None:
        max_cycles = max(script.cycles, script.go_at + last) + 3 * BOUND + 10000
    timeout = timeout or wall_limit(max_cycles)
    started = time.time()
    code, text = vsim.run(binary, [f"host={host_path}", f"stim={stim_path}",
                                   f"out={out_path}", f"bp={bp}", f"seed={seed}",
                                   f"max_cycles={max_cycles}"],
                          timeout=timeout, cwd=folder)
    seconds = time.time() - started
    (folder / "sim.log").write_text(text)
    problems = []
    if code != 0:
        problems.append(f"simulator exit code {code}")
    for line in text.splitlines():
        if ("ERROR" in line or "%Error" in line or "Assertion failed" in line
                or "WATCHDOG" in line or "%Fatal" in line):
            problems.append(line.strip())
    log = parse_log(out_path) if out_path.exists() else Log()
    if log.unparsed:
        problems.append(f"output line {log.unparsed[0]}, the log is read no further")
    if log.watchdog:
        problems.append("cycle watchdog")
    if log.done is None:
        problems.append("no DONE line in the output")
    elif log.done["errors"]:
        problems.append(f"testbench counted {log.done['errors']} errors")
    return log, seconds, problems


def replay(log, span, timed=False, budget=None, **hooks):
    """Model of one segment, finished at the segment's last cycle."""
    model = TopModel(budget=budget, timed=timed, **hooks)
    model.run(transactions(log, span))
    end = span[1] if span[1] is not None else (log.done["cycle"] if log.done else model.now)
    model.finish(max(model.now, end - 1))
    return model


def pair_windows(records, views):
    """(record, view) pairs matched in order on window number and first tag,
    so a window present on one side only does not shift the rest."""
    pairs = []
    position = 0
    for record in records:
        h = header(record.beats)
        for index in range(position, len(views)):
            view = views[index]
            tag = view.tags[0] if view.tags else 0
            if view.number == h["window"] and tag == h["tag"]:
                pairs.append((record, view))
                position = index + 1
                break
    return pairs


def osd_starts(h):
    """(X, Z) OSD start of a budget-limited record: False where OSD did not
    run although the window stopped unconverged, which the model can only
    take from the design. The model reads it only with CFG_ALGO.OSD set."""
    return tuple(not (h[f"budget_{name}"] and not h[f"conv_{name}"] and not osd_ran(h, p))
                 for p, name in enumerate("xz"))


def budget_from_design(records, views):
    """Iteration and restart counts of the budget-limited windows and their
    OSD starts, keyed by (stream, window), for the model's budget input."""
    wanted, starts = {}, {}
    for record, view in pair_windows(records, views):
        h = header(record.beats)
        if h["budget_x"] or h["budget_z"]:
            wanted[(view.stream, view.number)] = (
                (h["iter_x"], h["restart_x"]) if h["budget_x"] else None,
                (h["iter_z"], h["restart_z"]) if h["budget_z"] else None)
            starts[(view.stream, view.number)] = osd_starts(h)
    return wanted, starts


def replay_with_budget(log, span, timed=False, passes=6, **hooks):
    """Replay, taking the iteration counts of budget-limited windows from
    the design as the model's budget input (see the model's notes), and
    the OSD starts of those windows (osd_starts)."""
    budget, fits = {}, {}
    model = None
    dut = [r for r in records_in(log, span) if r.complete]
    for _ in range(passes):
        model = replay(log, span, timed, budget or None, osd_fits=fits or None, **hooks)
        wanted, starts = {}, {}
        for record, view in pair_windows(dut, model.windows):
            h = header(record.beats)
            if h["budget_x"] or h["budget_z"]:
                wanted[(view.stream, view.number)] = (
                    h["iter_x"] if h["budget_x"] else None,
                    h["iter_z"] if h["budget_z"] else None)
                starts[(view.stream, view.number)] = osd_starts(h)
        if wanted == budget and starts == fits:
            break
        budget, fits = wanted, starts
    return model, budget


@dataclass
class Plan:
    """One simulation: its script, beats and settings, plus test data."""

    name: str
    script: Script
    beats: list = field(default_factory=list)
    bp: int = 0
    seed: int = 1
    extra: dict = field(default_factory=dict)
    max_cycles: int = None


def planned_cycles(plan):
    """Cycles of a plan's script and beats, the order of a batch."""
    if plan.max_cycles is not None:
        return plan.max_cycles
    last = max((beat.cycle for beat in plan.beats), default=0)
    return max(plan.script.cycles, plan.script.go_at + last)


def selected_plans(request, module, long_runs=True):
    """Return plan_<name>(**params) for every test of module this session runs.

    A test with a skipif mark is planned only when long_runs is true.
    """
    plans = []
    for item in request.session.items:
        if item.module is not module:
            continue
        planner = getattr(module, "plan_" + item.originalname[len("test_"):], None)
        if planner is None or item.get_closest_marker("skipif") is not None and not long_runs:
            continue
        params = item.callspec.params if hasattr(item, "callspec") else {}
        plans.append(planner(**params))
    return plans


class Batch:
    """Simulations of the selected tests, run in parallel on first use.

    The simulator is single threaded and far slower than the model, so
    every planned run is started at once on a thread pool and each test
    waits only for its own.
    """

    def __init__(self, binary, plans, jobs=None):
        self.binary = binary
        jobs = jobs or int(os.environ.get("TOL_SIM_JOBS", str(os.cpu_count() or 1)))
        self.pool = ThreadPoolExecutor(max_workers=max(1, jobs))
        self.futures = {}

        # longest scripts first, so the file does not end on one long run
        for plan in sorted(plans, key=planned_cycles, reverse=True):
            self.submit(plan)

    def submit(self, plan):
        if plan.name not in self.futures:
            self.futures[plan.name] = self.pool.submit(
                simulate, self.binary, plan.name, plan.script, plan.beats, plan.bp,
                plan.seed, plan.max_cycles)
        return self.futures[plan.name]

    def run(self, plan, timed=False, latency_limit=None, overflow=None):
        log, seconds, problems = self.submit(plan).result()
        outcome = evaluate(plan.name, log, timed, latency_limit, overflow)
        outcome.sim_seconds = seconds
        outcome.failures[:0] = [f"{plan.name}: {problem}" for problem in problems]
        note(outcome.summary())
        return outcome

    def close(self):
        self.pool.shutdown(wait=True, cancel_futures=True)


def evaluate(name, log, timed=False, latency_limit=None, overflow=None, replay=None):
    """Replay the model on a parsed log and compare everything.

    ``overflow`` names the rounds that overflow the ring, as
    ``overflow(segment, stream, round) -> bool``. ``replay`` is the budget
    replay, replay_with_budget() unless given.
    """
    replay = replay or replay_with_budget
    outcome = Outcome(name, log, [])
    if log.done is None or not log.runs:
        outcome.fail(f"{name}: the run did not finish, nothing compared")
        return outcome
    started = time.time()
    spans = segments(log)
    for number, span in enumerate(spans):
        cut = span[1] is not None
        hooks = {}
        if overflow is not None:
            hooks["overflow"] = functools.partial(overflow, number)
        model, budget = replay(log, span, timed, **hooks)

        # A split changes the windows after it, so each later drain is
        # decided again on the replay that takes the earlier splits.
        for _ in range(len(model.drains) + 2):
            choices, events = drain_splits(outcome, model, log, span, number)
            if all(model_choice(model, *key) == choice for key, choice in choices.items()):
                break
            hooks["drain_start"] = (lambda stream, first, choices=choices:
                                    choices.get((stream, first)))
            model, budget = replay(log, span, timed, **hooks)
        else:
            events.append(("fail", f"{name} segment {number}: the drain splits did not "
                                   f"settle over {len(model.drains) + 2} replays"))
        for kind, item in events:
            if kind == "fail":
                outcome.fail(item)
            elif kind == "drain":
                outcome.drains.append(item)
            else:
                note(item)
        outcome.models.append(model)
        outcome.budget_limited += len(budget)
        compare_records(outcome, model, log, span, cut, number)
        compare_reads(outcome, model, log, span)
        compare_responses(outcome, model, log, span)
    outcome.model_seconds = time.time() - started
    check_latency(outcome, latency_limit)
    check_budget_stops(outcome)
    check_drain_completion(outcome)
    check_irq(outcome)
    return outcome


# =============================================================================
# Drain split
# =============================================================================

def model_choice(model, stream, first):
    """True when the model made the window at round first a final window."""
    for view in model.windows + ([model.in_flight[1]] if model.in_flight else []):
        if view.stream == stream and view.first == first:
            return view.final
    return None


def split_rule(request, close, overflowed, first_of_stream, engines_free,
               previous_left, swap_possible):
    """Split that section 5.3 gives at the ports, or None when it allows both.

    ``request`` is Q, ``close`` is C (None when the round was not closed by
    a beat), ``engines_free`` is E and ``previous_left`` is L, each None
    when the port log does not hold it. True means the final window.
    """
    final = ((close is not None and request <= close + SPLIT_AFTER_CLOSE)
             or (not overflowed and previous_left is not None
                 and request <= previous_left - SPLIT_BEFORE_READOUT))
    ordinary = (close is not None and request >= close + SPLIT_CLOSE_MARGIN
                and (first_of_stream or (engines_free is not None
                                         and request >= engines_free - SPLIT_ENGINES_FREE))
                and not swap_possible)
    if final and ordinary:
        raise AssertionError(f"drain split rules overlap at request cycle {request}")
    return True if final else False if ordinary else None


def drain_splits(outcome, model, log, span, segment):
    """Split of the last rounds at every drain, decided from the ports.

    The window that ends at the drain point may be ordinary or final when
    its last round closed before the request. Section 5.3 decides it from
    the cycles Q, C, E and L (split_rule), and a decided split that the
    design did not take is a failure. A round closed by the IDLE timeout has
    no closing beat, so only the L figure applies to it. When the drain-point
    round did not overflow, no overflowed round can have been waiting at the
    request, since rounds overflow in order. A swap counts as
    possibly pending when a SWAP write was accepted after the previous
    window's last round closed (the stream start for the first window) and
    before the request can have reached the sequencer. Returns {(stream,
    first round): final} for the model's replay, and the failures, drains
    and notes of this model as (kind, item) events.
    """
    dut = [r for r in records_in(log, span) if r.complete]
    by_window = {(view.stream, view.number): record
                 for record, view in pair_windows(dut, model.windows)}
    swaps = [w[0] for w in log.reg_writes
             if inside(w[0], span) and w[1] == bx.REG_CTRL and w[2] & CTRL_SWAP
             and w[3] & 1 and w[4] == OKAY]
    choices, events = {}, []
    for stream_number, request, point, closed_by_drain in model.drains:
        stream = model.all_streams[stream_number]
        # W of the configuration the window started with, since a later swap
        # may have changed it
        views = [v for v in model.windows if v.stream == stream_number
                 and v.first + v.length - 1 == point
                 and (not v.final or v.length == v.config.w)]
        if not views:
            continue
        view = views[0]
        width = view.config.w
        last_round = stream.rounds[point]
        previous = by_window.get((stream_number, view.number - 1))
        before = by_window.get((stream_number, view.number - 2))
        since = stream.start
        if view.number > 0:
            earlier = [v for v in model.windows if v.stream == stream_number
                       and v.number == view.number - 1]
            since = (getattr(stream.rounds[earlier[0].last_round], "closed_at", None)
                     if earlier else None)
        close = None if closed_by_drain else getattr(last_round, "closing_beat", None)
        figures = dict(
            close=close,
            engines_free=previous.first if previous else None,
            previous_left=before.last if before else None,
            swap_possible=since is None or any(
                since <= cycle <= request + SPLIT_REQUEST_TRAVEL for cycle in swaps))
        if closed_by_drain:
            rule = True
        else:
            rule = split_rule(request, close, last_round.overflow, view.number == 0,
                              figures["engines_free"], figures["previous_left"],
                              figures["swap_possible"])

        # the design's choice, from the header of its record of this window
        seen = None
        tag = view.tags[0] if view.tags else 0
        for record in dut:
            h = header(record.beats)
            if h["window"] == view.number and h["tag"] == tag \
                    and record.first > stream.start:
                if h["final"] and h["length"] == width:
                    seen = True
                elif not h["final"] and h["length"] == width:
                    seen = False
                break

        closed_text = ("closed by the request" if closed_by_drain else
                       f"closing beat in cycle {close}" if close is not None else
                       "closed without a closing beat")
        where = (f"{outcome.name} segment {segment}: drain of stream {stream_number} "
                 f"requested in cycle {request}, window {view.number} (rounds "
                 f"{view.first}..{point}, last round {closed_text})")
        figure_text = ", ".join(f"{key} {value}" for key, value in figures.items())
        if rule is not None and seen is not None and seen != rule:
            events.append(("fail", f"{where}: wrong split, the design made it "
                         f"{'the final' if seen else 'an ordinary'} window, but "
                         f"section 5.3 gives {'the final' if rule else 'an ordinary'} "
                         f"window ({figure_text})"))
        choice = rule if rule is not None else seen
        if choice is not None:
            choices[(stream_number, view.first)] = choice
        events.append(("drain", dict(segment=segment, stream=stream_number,
                                     window=view.number, first=view.first,
                                     request=request, rule=rule, seen=seen, **figures)))
        if rule is None:
            events.append(("note", f"{where}: section 5.3 allows either split "
                                   f"({figure_text}), the design's "
                                   f"{'none' if seen is None else 'final' if seen else 'ordinary'}"
                                   f" choice is taken"))
    return choices, events


def compare_records(outcome, model, log, span, cut, segment):
    """Every record beat by beat; a reset may cut the tail of the list."""
    dut = records_in(log, span)
    expected = model.records
    cfg = model.config
    names = sections(cfg.n, cfg.m[0], cfg.m[1]) if cfg else []
    tag = f"{outcome.name} segment {segment}"
    if cut:
        complete = [r for r in dut if r.complete]
        if len(complete) > len(expected):
            outcome.fail(f"{tag}: {len(complete)} records before the reset, model "
                         f"has only {len(expected)}")
        reset_at = span[1]
        for view in model.windows[len(complete):]:
            if view.stamp is not None and reset_at - view.stamp > BOUND \
                    and not view.final:
                outcome.fail(f"{tag}: window {view.number} (stamp {view.stamp}) had "
                             f"{reset_at - view.stamp} cycles before the reset and "
                             f"left no record")
                break
    elif len(dut) != len(expected):
        outcome.fail(f"{tag}: {len(dut)} records, model {len(expected)}")

    for i, (record, beats) in enumerate(zip(dut, expected)):
        view = model.windows[i]
        if getattr(view, "config", None) is not None:
            names = sections(view.config.n, view.config.m[0], view.config.m[1])
        where = (f"{tag}: record {i} (stream {view.stream} window {view.number}, "
                 f"rounds {view.first}..{view.first + view.length - 1})")
        if not record.complete and not cut:
            outcome.fail(f"{where}: record without tlast")
        if record.complete and len(record.beats) != len(beats):
            outcome.fail(f"{where}: {len(record.beats)} beats, expected {len(beats)}")
        wrong = [b for b, (got, want) in enumerate(zip(record.beats, beats)) if got != want]
        if wrong:
            detail = []
            for b in wrong[:4]:
                section = names[b] if b < len(names) else f"beat {b}"
                detail.append(f"beat {b} ({section}) expected {beats[b]:016x} seen "
                              f"{record.beats[b]:016x}")
            outcome.fail(f"{where}: {len(wrong)} beats differ; expected header "
                         f"[{header_text(beats)}], seen [{header_text(record.beats)}]; "
                         + "; ".join(detail))
        if record.complete:
            outcome.matched.append((segment, i, record, view, model))


def compare_reads(outcome, model, log, span):
    """Logged register reads against the model read of the same cycle."""
    expected = {}
    for cycle, addr, value, resp in model.reads:
        expected.setdefault((cycle, addr), (value, resp))
    for cycle, addr, data, resp, tag in log.logged:
        if not inside(cycle, span) or tag == "Q":
            continue
        value, want_resp = expected.get((cycle, addr), (None, None))
        name = register_name(addr)
        if want_resp is None:
            outcome.fail(f"{outcome.name}: read of {name} at cycle {cycle} not modelled")
            continue
        if resp != want_resp:
            outcome.fail(f"{outcome.name}: read of {name} at cycle {cycle} answered "
                         f"{resp}, expected {want_resp}")
        if value is None:
            continue
        mask = STATUS_MODELLED if addr == bx.REG_STATUS else 0xFFFFFFFF
        if (data ^ value) & mask:
            outcome.fail(f"{outcome.name}: {name} at cycle {cycle} read {data:08x}, "
                         f"expected {value:08x} under mask {mask:08x}")


def compare_responses(outcome, model, log, span):
    """Register write, table write and table read responses and data."""
    want = {}
    for cycle, addr, resp in model.reg_responses:
        want.setdefault((cycle, addr), resp)
    for cycle, addr, data, strobe, resp in log.reg_writes:
        if inside(cycle, span) and want.get((cycle, addr)) != resp:
            outcome.fail(f"{outcome.name}: write of {register_name(addr)} = {data:08x} "
                         f"at cycle {cycle} answered {resp}, expected "
                         f"{want.get((cycle, addr))}")

    by_burst = {}
    for cycle, ident, worst, responses in model.table_responses:
        by_burst.setdefault(ident, []).extend(responses)
    for burst in log.table_writes:
        if not inside(burst.cycle, span):
            continue
        responses = by_burst.get(id(burst), [])
        worst = max(responses, key=bx.RESP_RANK.get, default=None)
        if worst != burst.resp:
            outcome.fail(f"{outcome.name}: table burst at {burst.addr:05x} (cycle "
                         f"{burst.cycle}, {len(burst.beats)} beats) answered "
                         f"{burst.resp}, expected {worst}")

    reads = [r for r in log.table_reads if inside(r["cycle"], span)]
    for read, modelled, known in zip(reads, model.table_reads, model.read_known):
        _, addr, value, resp = modelled
        if read["resp"] != resp:
            outcome.fail(f"{outcome.name}: table read {addr:05x} answered "
                         f"{read['resp']}, expected {resp}")
        elif known and read["data"] != value:
            outcome.fail(f"{outcome.name}: table read {addr:05x} gave "
                         f"{read['data']:016x}, expected {value:016x}")


def deadline_starts(outcome):
    """(record, deadline start) per matched record, section 12.

    The readout of the window before a final window ends before that
    window's record offers its first beat, so the later of the request and
    that first beat is the latest the final window's deadline can start.
    """
    starts = []
    previous_first = {}
    for segment, i, record, view, model in outcome.matched:
        key = (segment, view.stream)
        if view.final:
            start = max(view.drain_cycle, previous_first.get(key, view.drain_cycle))
        else:
            start = view.stamp
        starts.append((record, view, start))
        previous_first[key] = record.first
    return starts


def check_latency(outcome, limit):
    """Latency of every window; fail above limit when one is given."""
    for record, view, start in deadline_starts(outcome):
        latency = record.last - start
        outcome.latencies.append((view.stream, view.number, latency))
        if limit is not None and latency > limit:
            outcome.fail(f"{outcome.name}: window {view.number} of stream {view.stream} "
                         f"left {latency} cycles after its deadline start {start}, "
                         f"limit {limit}")


def irq_level(log, cycle):
    level = 0
    for at, value in log.irq:
        if at > cycle:
            break
        level = value
    return level


def check_irq_reads(outcome):
    """o_irq in the cycle of every IRQ_STATUS read matches the read value."""
    log = outcome.log
    for span in segments(log):
        enable = 0
        writes = [w for w in log.reg_writes if inside(w[0], span)
                  and w[1] == bx.REG_IRQ_ENABLE and w[4] == OKAY]
        for cycle, addr, data, resp, _ in log.logged:
            if addr != bx.REG_IRQ_STATUS or not inside(cycle, span):
                continue
            enable = 0
            for at, _, value, strobe, _ in writes:
                if at < cycle:
                    mask = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)
                    enable = ((enable & ~mask) | (value & mask)) & bx.IRQ_MASK
            wanted = int(bool(data & enable))
            if irq_level(log, cycle) != wanted:
                outcome.fail(f"{outcome.name}: o_irq is {irq_level(log, cycle)} in cycle "
                             f"{cycle} with IRQ_STATUS {data:05x} and IRQ_ENABLE "
                             f"{enable:05x}")


def check_irq(outcome):
    """o_irq at the end equals IRQ_STATUS & IRQ_ENABLE of the model."""
    check_irq_reads(outcome)
    if not outcome.models or not outcome.log.irq:
        return
    model = outcome.models[-1]
    level = outcome.log.irq[-1][1]
    if level != int(model.irq):
        outcome.fail(f"{outcome.name}: o_irq ends at {level}, model IRQ_STATUS "
                     f"{model.irq_status:05x} enable {model.regs[bx.REG_IRQ_ENABLE]:05x}")


def check_latency_max(outcome):
    """LATENCY_MAX read at the end equals the largest measured latency."""
    if not outcome.latencies:
        outcome.fail(f"{outcome.name}: no window to measure")
        return
    seen = outcome.last_read(bx.REG_LATENCY_MAX)
    largest = max(entry[2] for entry in outcome.latencies)
    if seen != largest:
        outcome.fail(f"{outcome.name}: LATENCY_MAX reads {seen}, largest measured "
                     f"latency is {largest}")


def check_budget_stops(outcome):
    """Every budget stop is justified by the rule of section 6.6.

    A stop is decided before the record's first beat leaves. The right side
    of the rule only falls with time and the left side only grows, so if an
    iteration fits at that beat, it fitted at the decision too. BACKLOG
    counts every round stamped by then, which can only excuse a stop.

    The tail is that of the window, which for a final window includes the
    readout of its rounds beyond C. The queued windows are those that the
    window's own W and C form from the rounds closed by then, as the design
    sees them while the window decodes, and while a swap may be pending also
    those of the staged W and C with the staged BOUND and ZERO. A SWAP write
    accepted from the deadline start less BOUND to the first beat counts as
    possibly pending, so the check can only be more lenient than the design.
    The model's later windows cannot stand for either queue, because the
    outcome of a pending swap is open until the swap point.
    """
    starts = {id(record): start for record, _, start in deadline_starts(outcome)}
    for segment, i, record, view, model in outcome.matched:
        h = header(record.beats)
        if not (h["budget_x"] or h["budget_z"]):
            continue
        # the configuration the window decoded with, which a later swap may change
        cfg = getattr(view, "config", model.config)
        stream = model.all_streams[view.stream]
        t = record.first
        deadline = starts[id(record)] + cfg.latency_bound
        tail = decoder.window_tail(cfg.budget_tail, cfg.n, view.commit, cfg.c)
        limit = deadline - tail
        drained = stream.drain_point is not None and stream.drain_cycle <= t
        geometries = [(cfg.w, cfg.c, cfg.latency_bound, cfg.cost_zero)]
        if swap_written(outcome.log, starts[id(record)] - cfg.latency_bound, t):
            geometries.append(staged_geometry(outcome.log, t, cfg))
        later = 0
        for w, c, bound, zero in geometries:
            if not (2 <= w <= 12 and 1 <= c < w):
                continue
            first = view.first + view.commit
            q = 1
            while q <= 24:
                base = first + (q - 1) * c
                last = base + w - 1
                if last >= len(stream.rounds) or not stream.rounds[last].closed \
                        or stream.rounds[last].stamp > t:
                    break
                if drained and stream.drain_point + 1 - base <= w:
                    break
                limit = min(limit, stream.rounds[last].stamp + bound - tail - q * zero)
                later += 1
                q += 1
        backlog = sum(1 for r in stream.rounds[view.last_round + 1:] if r.stamp <= t)
        limit -= backlog * cfg.budget_step
        for p in (0, 1):
            if not (h["budget_x"], h["budget_z"])[p]:
                continue
            length = cfg.cost_iter
            found = [e for e in outcome.log.logged if e[1] == bx.REG_ITER_LEN]
            if found:
                length = max(length, (found[-1][2] >> (16 * p)) & 0xFFFF)
            # a stop may be a refused restart, which needs its drain as well,
            # with the write phase at its bound before measurement
            osd = cfg.decode.osd
            need = (decoder.restart_room(length, osd=osd) if cfg.decode.restarts
                    else decoder.iteration_room(length, osd=osd))
            if t + need <= limit:
                outcome.fail(f"{outcome.name}: window {view.number} type {'XZ'[p]} "
                             f"flagged budget-limited after "
                             f"{(h['iter_x'], h['iter_z'])[p]} iterations, but at its "
                             f"first record beat (cycle {t}) an iteration of {need} cycles "
                             f"still fits: limit {limit} (deadline {deadline}, backlog "
                             f"{backlog}, {later} queued)")


def swap_before_offer(n, masks):
    """Cycles before the previous record's first offer by which a SWAP write
    still reaches the window, for N qubits and the larger K of the two types
    (section 9.5)."""
    return 5 + masks * -(-n // 64) if masks else 3


def swap_written(log, since, until):
    """A CTRL write with SWAP set accepted in the cycles since..until."""
    return any(since <= cycle <= until and addr == bx.REG_CTRL and data & CTRL_SWAP
               and resp == OKAY for cycle, addr, data, _, resp in log.reg_writes)


def staged_geometry(log, cycle, cfg):
    """(W, C, BOUND, ZERO) staged at a cycle, from the last writes before it,
    and the window's own values where no write was made."""
    regs = {bx.REG_CFG_WINDOW: cfg.w | (cfg.c << 8),
            bx.REG_CFG_LATENCY: cfg.latency_bound,
            bx.REG_CFG_COST: cfg.cost_iter | (cfg.cost_zero << 16)}
    for at, addr, data, strobe, resp in log.reg_writes:
        if at <= cycle and addr in regs and resp == OKAY:
            mask = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)
            regs[addr] = (regs[addr] & ~mask) | (data & mask)
    window = regs[bx.REG_CFG_WINDOW]
    return (window & 0xF, (window >> 8) & 0xF, regs[bx.REG_CFG_LATENCY] & 0xFFFF,
            (regs[bx.REG_CFG_COST] >> 16) & 0xFFFF)


def check_drain_completion(outcome):
    """DRAIN reads pending until the final record's last beat has left."""
    log = outcome.log
    finals = [(record, view) for _, _, record, view, _ in outcome.matched if view.final]
    for record, view in finals:
        reads = [r for r in log.reg_reads if r[1] == bx.REG_CTRL
                 and view.drain_cycle < r[0] < record.last]
        early = [r for r in reads if not r[2] & CTRL_DRAIN]
        if early:
            outcome.fail(f"{outcome.name}: CTRL.DRAIN read 0 in cycle {early[0][0]}, before "
                         f"the final record of window {view.number} left in cycle "
                         f"{record.last}")


# =============================================================================
# GF(2) checks
# =============================================================================

def window_code(code, view, model):
    """Configuration a window decoded with and its code.

    ``code`` is the code of the run, or a function of that configuration
    for a run whose swaps change the code.
    """
    cfg = getattr(view, "config", None) or model.config
    return cfg, code(cfg) if callable(code) else code


def converged_windows_reproduce(outcome, code):
    """Every window the design flagged converged solves its detectors.

    Two checks per converged type: the model's full window state gives the
    detectors (gf2.reproduces_detectors), and the design's own net
    correction and boundary flips give the xor of the committed rounds'
    detectors, H net + f(C-1) = sum over t < C of d(t).
    """
    field2 = galois.GF(2)
    checked = 0
    for segment, i, record, view, model in outcome.matched:
        h = header(record.beats)
        cfg, window = window_code(code, view, model)
        nx = -(-cfg.n // 64)
        offsets = [2, 2 + nx]
        boundary_at = [2 + 2 * nx, 2 + 2 * nx + -(-cfg.m[0] // 64)]
        for p in (0, 1):
            if not (h["conv_x"], h["conv_z"])[p]:
                continue
            m = cfg.m[p]
            net = unpack(record.beats[offsets[p]:offsets[p] + nx], cfg.n)
            boundary = unpack(record.beats[boundary_at[p]:boundary_at[p] + -(-m // 64)], m)
            types = view.types[p]
            matrix = window.h(p)
            detectors = np.asarray(types["detectors"], dtype=np.uint8)
            if not gf2.reproduces_detectors(matrix, view.length, types["e"], types["f"],
                                            detectors):
                outcome.fail(f"{outcome.name}: window {view.number} type {'XZ'[p]} "
                             f"flagged converged but its state misses a detector")
            folded = np.bitwise_xor.reduce(detectors[:view.commit], axis=0)
            parity = np.asarray(field2(matrix) @ field2(net), dtype=np.uint8) ^ boundary
            if not np.array_equal(parity, folded):
                outcome.fail(f"{outcome.name}: window {view.number} type {'XZ'[p]}: the "
                             f"record's net correction and boundary flips miss the "
                             f"committed detectors")
            checked += 1
    return checked


def osd_windows_reproduce(outcome, code):
    """Every window type flagged OSD_CORRECTED solves its committed detectors.

    Two checks per corrected type over GF(2). The model's committed state
    (e and f after the flips) satisfies every detector of rounds 0 to R-1,
    and the record's own net correction and boundary flips give the xor of
    those detectors, H net + f(R-1) = sum over t < R of d(t). Later rounds
    are not constrained by OSD. Returns the number of types checked.
    """
    field2 = galois.GF(2)
    checked = 0
    for segment, i, record, view, model in outcome.matched:
        h = header(record.beats)
        cfg, window = window_code(code, view, model)
        nx = -(-cfg.n // 64)
        offsets = [2, 2 + nx]
        boundary_at = [2 + 2 * nx, 2 + 2 * nx + -(-cfg.m[0] // 64)]
        for p in (0, 1):
            if not (h["osd_corr_x"], h["osd_corr_z"])[p]:
                continue
            where = f"{outcome.name}: window {view.number} type {'XZ'[p]}"
            m = cfg.m[p]
            commit = view.commit
            matrix = field2(window.h(p))
            types = view.types[p]
            detectors = np.asarray(types["detectors"], dtype=np.uint8)
            e = np.asarray(types["e"], dtype=np.uint8)
            f = np.asarray(types["f"], dtype=np.uint8)
            for t in range(commit):
                parity = np.asarray(matrix @ field2(e[t]), dtype=np.uint8) ^ f[t]
                if t > 0:
                    parity ^= f[t - 1]
                if not np.array_equal(parity, detectors[t]):
                    outcome.fail(f"{where} flagged OSD_CORRECTED, but the model's state "
                                 f"misses a detector of committed round {t}")
                    break
            net = unpack(record.beats[offsets[p]:offsets[p] + nx], cfg.n)
            boundary = unpack(record.beats[boundary_at[p]:boundary_at[p] + -(-m // 64)], m)
            folded = np.bitwise_xor.reduce(detectors[:commit], axis=0)
            parity = np.asarray(matrix @ field2(net), dtype=np.uint8) ^ boundary
            if not np.array_equal(parity, folded):
                outcome.fail(f"{where}: the record's net correction and boundary flips "
                             f"miss the committed detectors after OSD")
            checked += 1
    return checked


def unpack(words, count):
    bits = np.zeros(count, dtype=np.uint8)
    for w, word in enumerate(words):
        for b in range(64):
            if 64 * w + b < count:
                bits[64 * w + b] = (word >> b) & 1
    return bits


def matrix_from_row_words(words_by_index, n, m, groups, ncp):
    """Check matrix rebuilt from row table words (index -> word)."""
    h = np.zeros((m, n), dtype=np.uint8)
    for g in range(groups):
        for k in range(ncp):
            low = words_by_index.get(2 * (g * ncp + k), 0)
            high = words_by_index.get(2 * (g * ncp + k) + 1, 0)
            check = low & 0x3FF
            if check == compiler.CHECK_NONE:
                continue
            columns = [(low >> (16 + 11 * i)) & 0x7FF for i in range(4)]
            columns += [(high >> (16 + 11 * i)) & 0x7FF for i in range(4)]
            for column in columns:
                if column != compiler.COLUMN_NONE:
                    h[check, column] ^= 1
    return h


# =============================================================================
# Synthetic log for checking the checker
# =============================================================================

def synthetic_log(img, beats, delay=3000, drain_start=None, drain_after=2 * PERIOD):
    """Port log of an ideal run built without a simulator.

    The image, swap and enable are placed on consecutive cycles, the beats
    follow, a drain ends the stream ``drain_after`` cycles after the last
    beat, and every record the model produces leaves ``delay`` cycles after
    its deadline start. ``drain_start`` is handed to the model that makes
    the records.
    """
    log = Log()
    log.runs = [0]
    cycle = 1
    for address, data, strobe in img.writes:
        burst = TableBurst(cycle, address, 0, 3, bx.INCR, 1, OKAY, [(cycle, data, strobe)])
        log.table_writes.append(burst)
        cycle += 1
    for address, value in list(img.registers) + [(bx.REG_CTRL, CTRL_SWAP),
                                                 (bx.REG_CTRL, CTRL_ENABLE)]:
        log.reg_writes.append((cycle, address, value, 0xF, OKAY))
        cycle += 1
    log.go = cycle + 8
    for beat in beats:
        log.beats.append((log.go + beat.cycle, beat.tdata, beat.tuser, beat.tlast))
    drain = log.beats[-1][0] + drain_after
    log.reg_writes.append((drain, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, 0xF, OKAY))
    end = drain + 4 * BOUND
    log.done = dict(cycle=end, errors=0, records=0, lost=0)

    model = replay(log, (0, None), drain_start=drain_start)
    previous = None
    for beats_out, view in zip(model.records, model.windows):
        start = view.stamp if not view.final else max(view.drain_cycle, previous or 0)
        first = max(start + delay, (previous or 0) + 1)
        for i, data in enumerate(beats_out):
            log.outputs.append((first + i, data, int(i == len(beats_out) - 1)))
        previous = first + len(beats_out) - 1
    # the ring frees the rounds before a window when that window starts
    log.heads = [(view.start + 1, view.first) for view in model.windows if view.first]
    log.irq.append((0, 0))
    for address in FINAL_READS:
        end += 2
        log.reg_reads.append((end, address, 0, OKAY))
    final = replay(log, (0, None), drain_start=drain_start)
    for cycle, address, value, resp in final.reads:
        log.logged.append((cycle, address, value if value is not None else 0, resp, "L"))
    log.done["cycle"] = end + 4
    return log


def save_summary(outcome, extra=None):
    folder = RUNS / outcome.name
    folder.mkdir(parents=True, exist_ok=True)
    data = dict(name=outcome.name, failures=outcome.failures,
                records=len(outcome.matched), budget_limited=outcome.budget_limited,
                latencies=outcome.latencies, sim_seconds=outcome.sim_seconds,
                model_seconds=outcome.model_seconds,
                cycles=outcome.log.done["cycle"] if outcome.log.done else None)
    data.update(extra or {})
    (folder / "summary.json").write_text(json.dumps(data, indent=1))


# =============================================================================
# Shared build and seeded runs
# =============================================================================

def build_top_shared(name):
    """Build tb_top into build/<name> once for every worker that asks.

    A lock file serializes the workers, and a binary newer than every
    source is reused, so two pytest workers never verilate into one folder.
    """
    import fcntl

    sources = vsim.testbench_sources("tol_top", "tb_top")
    missing = [s for s in sources if not Path(s).exists()]
    if missing:
        raise FileNotFoundError("tol_top sources missing: "
                                + ", ".join(Path(s).name for s in missing))
    folder = vsim.BUILD / os.environ.get("TOL_BUILD_PREFIX", "") / name
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / "tb_top"
    with open(folder / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        newest = max(Path(s).stat().st_mtime for s in sources + [vsim.__file__])
        if binary.exists() and binary.stat().st_mtime > newest:
            return binary
        jobs = os.environ.get("TOL_BUILD_JOBS", str(min(8, os.cpu_count() or 1)))
        started = time.time()
        binary = vsim.build("tb_top", sources, name, extra=["-j", jobs])
        note(f"build of tb_top into {name} took {time.time() - started:.0f} s")
        return binary


def simulate_seeded(binary, name, script, beats=(), bp=0, seed=1, ram_seed=1,
                    max_cycles=None, timeout=None, expect_failure=False):
    """simulate() with ram_seed as the Verilator seed of the initial state.

    The run starts from +verilator+rand+reset+2, so every RAM word and
    every register before reset takes a value drawn from ram_seed.
    expect_failure is passed to vsim.run for the run of a known issue.
    """
    folder = RUNS.parent.parent / Path(binary).parent.name / "runs" / name
    with run_folder(folder):
        return _simulate_seeded(binary, folder, script, beats, bp, seed, ram_seed, max_cycles,
                                timeout, expect_failure)


def _simulate_seeded(binary, folder, script, beats, bp, seed, ram_seed, max_cycles, timeout,
                     expect_failure):
    host_path = folder / "host.txt"
    stim_path = folder / "stim.txt"
    out_path = folder / "out.txt"
    script.write(host_path)
    stim.write_stim_file(stim_path, list(beats))
    last = max((b.cycle for b in beats), default=0)
    if max_cycles is None:
        max_cycles = max(script.cycles, script.go_at + last) + 3 * BOUND + 10000
    timeout = timeout or wall_limit(max_cycles)
    plusargs = [f"host={host_path}", f"stim={stim_path}", f"out={out_path}",
                f"bp={bp}", f"seed={seed}", f"max_cycles={max_cycles}"]
    started = time.time()
    returncode, text = vsim.run(binary, plusargs, timeout=timeout, cwd=folder, seed=ram_seed,
                                expect_failure=expect_failure)
    seconds = time.time() - started
    (folder / "sim.log").write_text(text)
    problems = []
    if returncode != 0:
        problems.append(f"simulator exit code {returncode}")
    for line in text.splitlines():
        if ("ERROR" in line or "%Error" in line or "Assertion failed" in line
                or "WATCHDOG" in line or "%Fatal" in line):
            problems.append(line.strip())
    log = parse_log(out_path) if out_path.exists() else Log()
    if log.unparsed:
        problems.append(f"output line {log.unparsed[0]}, the log is read no further")
    if log.watchdog:
        problems.append("cycle watchdog")
    if log.done is None:
        problems.append("no DONE line in the output")
    elif log.done["errors"]:
        problems.append(f"testbench counted {log.done['errors']} errors")
    return log, seconds, problems


class SeededBatch(Batch):
    """Batch whose plans may name a Verilator seed in extra["ram_seed"].

    A plan with extra["known_issue"] set belongs to a test of the known
    issues (conftest.py), whose run stops on a design assertion and so
    leaves no coverage data.
    """

    def submit(self, plan):
        if plan.name not in self.futures:
            self.futures[plan.name] = self.pool.submit(
                simulate_seeded, self.binary, plan.name, plan.script, plan.beats,
                plan.bp, plan.seed, plan.extra.get("ram_seed", 1), plan.max_cycles,
                expect_failure=plan.extra.get("known_issue", False))
        return self.futures[plan.name]


def segment_latencies(outcome):
    """(segment, stream, window, latency) of every matched record."""
    out = []
    for (record, view, start), entry in zip(deadline_starts(outcome), outcome.matched):
        out.append((entry[0], view.stream, view.number, record.last - start))
    return out


def patch_samples(beats, origin, ptype, rounds, samples):
    """Beats with the given sample codes replaced.

    ``samples`` maps a sample index of type ptype to its new 16-bit code,
    applied in every round of ``rounds``.
    """
    out = []
    for beat, where in zip(beats, origin):
        fields = stim.split_tuser(beat.tuser)
        if where["round"] in rounds and fields["type"] == ptype:
            lanes = stim.split_tdata(beat.tdata)
            for lane in range(8):
                index = fields["index"] + lane
                if index in samples:
                    lanes[lane] = samples[index]
            beat = stim.Beat(beat.cycle, stim.pack_lanes(lanes), beat.tuser, beat.tlast)
        out.append(beat)
    return out


# =============================================================================
# Budget replay with restarts
# =============================================================================

def design_budget(iterations, restarts):
    """Budget of one type that lets the model run exactly what the design ran.

    A restart needs more room than an iteration (section 6.6), so the design
    can refuse a restart and still run iterations. The design's restart count
    stands in for that decision as its iteration count does for the others.
    A restart is granted even when the iteration count is used up, because
    the right side can fall during its drain so that the new run's first
    iteration is refused.
    """
    granted = [0]

    def allowed(done, restart):
        if restart:
            if granted[0] >= restarts:
                return False
            granted[0] += 1
            return True
        return done < iterations

    return allowed


def replay_with_design_budget(log, span, timed=False, passes=6, **hooks):
    """replay_with_budget() that also takes the restart counts of budget-limited
    windows from the design."""
    wanted_last, fits = {}, {}
    model = None
    dut = [r for r in records_in(log, span) if r.complete]
    for _ in range(passes):
        budget = {key: tuple(None if value is None else design_budget(*value)
                             for value in pair)
                  for key, pair in wanted_last.items()}
        model = replay(log, span, timed, budget or None, osd_fits=fits or None, **hooks)
        wanted, starts = budget_from_design(dut, model.windows)
        if wanted == wanted_last and starts == fits:
            break
        wanted_last, fits = wanted, starts
    return model, wanted_last


def evaluate_restarts(name, log, timed=False, latency_limit=None, overflow=None):
    """evaluate() on replay_with_design_budget()."""
    return evaluate(name, log, timed, latency_limit, overflow,
                    replay=replay_with_design_budget)


class RestartBatch(SeededBatch):
    """SeededBatch whose runs are compared through evaluate_restarts()."""

    def run(self, plan, timed=False, latency_limit=None, overflow=None):
        log, seconds, problems = self.submit(plan).result()
        outcome = evaluate_restarts(plan.name, log, timed, latency_limit, overflow)
        outcome.sim_seconds = seconds
        outcome.failures[:0] = [f"{plan.name}: {problem}" for problem in problems]
        note(outcome.summary())
        return outcome


def latency_register_range(outcome):
    """Range the final LATENCY_MAX may take in the last reset segment.

    An ordinary window's latency is known exactly. A final window's deadline
    start is the later of the drain request and the end of the previous
    window's readout, which is not seen at the ports, so its latency lies
    between the figure measured from the previous record's first beat and
    the one measured from the drain request.
    """
    starts = deadline_starts(outcome)
    last = max((entry[0] for entry in outcome.matched), default=None)
    low = high = None
    for (record, view, start), entry in zip(starts, outcome.matched):
        if entry[0] != last:
            continue
        measured = record.last - start
        widest = record.last - view.drain_cycle if view.final else measured
        low = measured if low is None else max(low, measured)
        high = widest if high is None else max(high, widest)
    return low, high


# =============================================================================
# Replay held to the design's records
# =============================================================================

class ObservedModel(TopModel):
    """TopModel whose windows hold the engines until the design's record.

    ``record_starts`` maps a first tag to the first beats of the design's
    records with that tag, in order. A window is held until the first of
    them at or after its start, and for good when its tag has no record. A
    flush then abandons exactly the windows that left no record, a swap
    waits for the windows the design had not finished, and a window of a
    later stream that repeats the tag of an abandoned one waits for its own
    record.
    """

    def __init__(self, record_starts, **options):
        self.record_starts = record_starts
        super().__init__(**options)

    def _cycles(self, stream_number, window):
        view = self.in_flight[1]
        starts = self.record_starts.get(view.tags[0] if view.tags else None, [])
        later = [first for first in starts if first >= self.now]
        if later:
            return later[0] - self.now
        return 0 if starts else 1 << 30


def record_starts(log, span):
    """First beats of the records of the span by first tag, for ObservedModel."""
    starts = {}
    for record in records_in(log, span):
        starts.setdefault(header(record.beats)["tag"], []).append(record.first)
    return starts


def observed_replay(log, span, timed=False, passes=6, **hooks):
    """Replay on ObservedModel.

    Budget-limited windows take their iteration and restart counts from the
    design (design_budget) and their OSD starts (osd_starts), repeated until
    both settle. The design performs a pending swap at the end of a window's
    readout, before the record's first beat that the model waits for, so
    the model ends the swap no later than the CTRL read that shows it ended
    (swap_ends). Without that, table beats written once SWAP reads clear
    would still find the swap pending in the model.
    """
    starts = record_starts(log, span)
    ends = swap_ends(log, span)
    dut = [r for r in records_in(log, span) if r.complete]
    wanted_last, fits = {}, {}
    model = None
    for _ in range(passes):
        budget = {key: tuple(None if value is None else design_budget(*value)
                             for value in pair)
                  for key, pair in wanted_last.items()}
        model = ObservedModel(starts, budget=budget or None, osd_fits=fits or None,
                              swap_ends=ends, **hooks)
        model.run(transactions(log, span))
        end = span[1] if span[1] is not None else log.done["cycle"]
        model.finish(max(model.now, end - 1))
        wanted, limited = budget_from_design(dut, model.windows)
        if wanted == wanted_last and limited == fits:
            break
        wanted_last, fits = wanted, limited
    return model, wanted_last
