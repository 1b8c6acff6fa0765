# =============================================================================
# test_cnp.py : tol_cnp unit tests against the bit-exact check update
# =============================================================================
"""Drive tb_cnp with random rows and check the new messages, the row status
and the result timing.

New messages come from the check-update functions of the reference model
(``tolmodel.decoder.min_sum_int`` and ``sum_product_int``). The unsatisfied
flag and the decimation candidate follow the interface specification (6.1,
6.5) and are computed here. The contract timing is the engine's: a row's
write phase starts RW_LATENCY cycles after its last read, which is
READ_PATH cycles before its last input reaches tol_cnp.
"""

import random
import sys
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
import pytest

import vsim

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tolmodel.decoder import min_sum_int, sum_product_int  # noqa: E402

BUILD_NAME = "cnp"
OUT = vsim.out_dir(BUILD_NAME)

SOURCES = [
    vsim.RTL / "tol_pkg.sv",
    vsim.RTL / "tol_lse_table.sv",
    vsim.RTL / "tol_lse.sv",
    vsim.RTL / "tol_ram_1r1w.sv",
    vsim.RTL / "tol_cnp_delay.sv",
    vsim.RTL / "tol_cnp_boxplus.sv",
    vsim.RTL / "tol_cnp_sp.sv",
    vsim.RTL / "tol_cnp_row.sv",
    vsim.RTL / "tol_cnp.sv",
    vsim.TB / "tb_cnp.sv",
]

# =============================================================================
# Contract constants
# =============================================================================
RES_EDGES = 10
CNP_LATENCY_MAX = 30
RW_LATENCY = 40
READ_PATH = 8                       # RD_LATENCY + VNP_RD_LATENCY
WRITE_START = RW_LATENCY - READ_PATH
MSG_MAX = 127

INFO_FIELDS = [  # slot_info_t, most significant first, with widths
    ("msg_addr", 11), ("slot", 3), ("first_slot", 1), ("last_slot", 1),
    ("meas", 1), ("round", 4), ("group", 6), ("iter_last", 1), ("iter", 8),
    ("epoch", 2), ("run_first", 1), ("copy_best", 1), ("best_src", 2),
]
INFO_W = sum(width for _, width in INFO_FIELDS)
VAR_W, BANK_W, ADDR_W = 15, 6, 9
LANE_W = 1 + BANK_W + ADDR_W + VAR_W
CAND_W = 8 + VAR_W + BANK_W + ADDR_W


def pack_info(info):
    value = 0
    for name, width in INFO_FIELDS:
        value = (value << width) | (info[name] & ((1 << width) - 1))
    return value


def pack_lane(valid, bank, addr, variable):
    return (valid << (BANK_W + ADDR_W + VAR_W)) | (bank << (ADDR_W + VAR_W)) \
        | (addr << VAR_W) | variable


def unpack_cand(value):
    return {"mag": value >> (VAR_W + BANK_W + ADDR_W),
            "variable": (value >> (BANK_W + ADDR_W)) & ((1 << VAR_W) - 1),
            "bank": (value >> ADDR_W) & ((1 << BANK_W) - 1),
            "addr": value & ((1 << ADDR_W) - 1)}


# =============================================================================
# Rows and their expected results
# =============================================================================
@dataclass
class Edge:
    q: int
    hd: int
    mag: int
    variable: int
    bank: int
    addr: int


@dataclass
class Row:
    """One check: its valid edges by position and its detector bit."""

    edges: dict
    det: int
    det_lane_only: bool   # det driven only with lane 2k+1, as tol_vnp does

    def positions(self):
        return sorted(self.edges)

    def messages(self, sum_product, alpha):
        """Rn by position, from the reference model."""
        positions = self.positions()
        q = np.array([[self.edges[p].q for p in positions]], dtype=np.int64)
        if sum_product:
            rn = sum_product_int(q, np.array([self.det]))
        else:
            rn = min_sum_int(q, np.array([self.det]), alpha)
        return {p: int(rn[0, i]) for i, p in enumerate(positions)}

    def unsat(self):
        parity = 0
        for edge in self.edges.values():
            parity ^= edge.hd
        return self.det ^ parity

    def candidate(self):
        best = min(self.edges.values(), key=lambda edge: (edge.mag, edge.variable))
        return {"mag": best.mag, "variable": best.variable,
                "bank": best.bank, "addr": best.addr}


@dataclass
class Layer:
    slots: int
    rows: list                      # per processor, Row or None
    info: list                      # slot_info_t fields per slot
    complete: int = -1              # cycle of the last input
    length: int = 0                 # issue cycles
    last_info: dict = field(default_factory=dict)


# =============================================================================
# Program generator
# =============================================================================
class Program:
    """Random layers, their input cycles and the write-phase schedule."""

    def __init__(self, ncp, seed, layers, conflict=0.3, gap=0.15, flushes=(),
                 slots=(2, 5)):
        self.ncp = ncp
        self.slot_range = slots
        self.rng = random.Random(seed)
        self.lines = []             # per cycle: dict of the program columns
        self.layers = []
        self.flush_cycles = []
        self.split_slots = 0
        self.conflict = conflict
        self.gap = gap
        self._generate(layers, dict(flushes))
        self._schedule_writes()

    # ------------------------------------------------------------ values
    def _q(self):
        r = self.rng.random()
        if r < 0.12:
            return self.rng.choice([MSG_MAX, -MSG_MAX])
        if r < 0.22:
            return 0
        if r < 0.32:
            return self.rng.choice([1, -1, 2, -2])
        return self.rng.randint(-MSG_MAX, MSG_MAX)

    def _mag(self, tie_set):
        r = self.rng.random()
        if r < 0.5:
            return self.rng.choice(tie_set)
        if r < 0.6:
            return 255
        return self.rng.randint(0, 255)

    def _row(self, slots, variables):
        rng = self.rng
        span = 2 * slots
        meas_new = span - 1             # f(j,t), always present
        others = list(range(span - 1))
        kind = rng.random()
        if kind < 0.06:
            count = 1
        else:
            count = rng.randint(2, span)
        chosen = sorted(rng.sample(others, count - 1) + [meas_new])
        tie_set = [rng.randint(0, 40) for _ in range(2)]
        flavour = rng.random()
        edges = {}
        for position in chosen:
            if flavour < 0.05:
                q = 0
            elif flavour < 0.10:
                q = rng.choice([MSG_MAX, -MSG_MAX])
            else:
                q = self._q()
            edges[position] = Edge(q=q, hd=rng.randint(0, 1), mag=self._mag(tie_set),
                                   variable=variables.pop(), bank=rng.randrange(64),
                                   addr=rng.randrange(512))
        return Row(edges=edges, det=rng.randint(0, 1), det_lane_only=rng.random() < 0.5)

    def _idle(self):
        rng = self.rng
        return {"flush": 0, "last": 0, "info": rng.getrandbits(INFO_W),
                "det": rng.getrandbits(self.ncp), "valid": [0] * (2 * self.ncp),
                "lanes": [self._garbage_lane() for _ in range(2 * self.ncp)]}

    def _garbage_lane(self):
        rng = self.rng
        return (rng.randint(-128, 127), rng.randint(0, 1), rng.randrange(256),
                rng.getrandbits(LANE_W))

    # ------------------------------------------------------------ layers
    def _layer(self):
        rng = self.rng
        slots = rng.randint(*self.slot_range)
        variables = rng.sample(range(1 << VAR_W), self.ncp * 2 * slots)
        rows = []
        for _ in range(self.ncp):
            rows.append(None if rng.random() < 0.08 else self._row(slots, variables))
        base = {name: rng.getrandbits(width) for name, width in INFO_FIELDS}
        info = []
        for s in range(slots):
            fields = dict(base)
            fields.update(msg_addr=(base["msg_addr"] + s) % 2048, slot=s,
                          first_slot=int(s == 0), last_slot=int(s == slots - 1),
                          meas=int(s == slots - 1))
            info.append(fields)
        return Layer(slots=slots, rows=rows, info=info)

    def _slot_cycles(self, layer, s, stop_before_last=False):
        """Input cycles of slot s: conflict subsets, the last one flagged."""
        rng = self.rng
        lanes = [(k, p) for k in range(self.ncp) for p in range(2)
                 if layer.rows[k] is not None and (2 * s + p) in layer.rows[k].edges]
        subsets = 1
        if lanes and rng.random() < self.conflict:
            subsets = min(len(lanes), rng.randint(2, 3))
        self.split_slots += int(subsets > 1)
        groups = [[] for _ in range(subsets)]
        order = list(lanes)
        rng.shuffle(order)
        for index, lane in enumerate(order):
            groups[index if index < subsets else rng.randrange(subsets)].append(lane)
        cycles = []
        for index, group in enumerate(groups):
            line = self._idle()
            line["info"] = pack_info(layer.info[s])
            line["last"] = int(index == subsets - 1)
            meas = s == layer.slots - 1
            for k in range(self.ncp):
                row = layer.rows[k]
                if not meas or row is None:
                    continue
                if row.det_lane_only:
                    line["det"] &= ~(1 << k)
                    if (k, 1) in group:
                        line["det"] |= row.det << k
                else:
                    line["det"] = (line["det"] & ~(1 << k)) | (row.det << k)
            for k, p in group:
                edge = layer.rows[k].edges[2 * s + p]
                line["valid"][2 * k + p] = 1
                line["lanes"][2 * k + p] = (edge.q, edge.hd, edge.mag,
                                            pack_lane(1, edge.bank, edge.addr, edge.variable))
            cycles.append(line)
        if stop_before_last:
            cycles[-1]["last"] = 0
        return cycles

    def _generate(self, count, flushes):
        rng = self.rng
        previous = None
        for _ in range(6):
            self.lines.append(self._idle())
        for index in range(count):
            if index in flushes and previous is not None:
                self._flush(previous, flushes[index])
                previous = None
            layer = self._layer()
            cycles = []
            for s in range(layer.slots):
                if s > 0 and rng.random() < self.gap:
                    cycles += [self._idle() for _ in range(rng.randint(1, 2))]
                cycles += self._slot_cycles(layer, s)
            if rng.random() < self.gap:
                for _ in range(rng.randint(1, 3)):
                    self.lines.append(self._idle())
            issue = sum(1 for line in cycles if line["valid"] != [0] * (2 * self.ncp)
                        or line["last"])
            start = len(self.lines)
            if previous is not None:
                # read phases never end earlier than the previous end plus its length
                short = previous.complete + previous.length - (start + len(cycles) - 1)
                for _ in range(max(0, short)):
                    self.lines.append(self._idle())
                start = len(self.lines)
            self.lines += cycles
            layer.complete = len(self.lines) - 1
            layer.length = issue
            layer.last_info = layer.info[-1]
            self.layers.append(layer)
            previous = layer
        for _ in range(WRITE_START + 16):
            self.lines.append(self._idle())

    def _flush(self, previous, delay):
        """Part of a layer, then a flush delay cycles after the last complete row."""
        partial = self._layer()
        flush_cycle = previous.complete + delay
        cycles = []
        for s in range(partial.slots - 1):
            cycles += self._slot_cycles(partial, s)
        cycles = cycles[:max(0, flush_cycle - len(self.lines))]
        while len(self.lines) + len(cycles) < flush_cycle:
            self.lines.append(self._idle())
        self.lines += cycles
        line = self._idle()
        line["flush"] = 1
        self.flush_cycles.append(len(self.lines))
        self.lines.append(line)
        for _ in range(2):
            self.lines.append(self._idle())

    def _schedule_writes(self):
        for line in self.lines:
            line["replay"] = 0
            line["pop"] = 0
        self.write_owner = {}
        for index, layer in enumerate(self.layers):
            first = layer.complete + WRITE_START
            last = first + layer.length - 1
            if any(layer.complete < f <= last for f in self.flush_cycles):
                continue
            while len(self.lines) <= last + 4:
                self.lines.append(self._idle())
                self.lines[-1]["replay"] = 0
                self.lines[-1]["pop"] = 0
            for cycle in range(first, last + 1):
                assert cycle not in self.write_owner, "write phases overlap"
                self.write_owner[cycle] = index
                self.lines[cycle]["replay"] = 1
                self.lines[cycle]["pop"] = int(cycle == last)

    def coverage(self):
        """Counts of the row features the tests are meant to reach."""
        rows = [row for layer in self.layers for row in layer.rows if row is not None]
        cover = {f"degree {n}": 0 for n in range(1, RES_EDGES + 1)}
        cover.update({f"slots {n}": 0 for n in range(2, 6)})
        cover.update({"candidate tie": 0, "q +-127": 0, "q 0": 0, "det lane": 0,
                      "det slot": 0, "split slot": self.split_slots})
        for layer in self.layers:
            cover[f"slots {layer.slots}"] += 1
        for row in rows:
            cover[f"degree {len(row.edges)}"] += 1
            mags = [edge.mag for edge in row.edges.values()]
            cover["candidate tie"] += int(mags.count(min(mags)) > 1)
            cover["q +-127"] += int(any(abs(edge.q) == MSG_MAX for edge in row.edges.values()))
            cover["q 0"] += int(any(edge.q == 0 for edge in row.edges.values()))
            cover["det lane" if row.det_lane_only else "det slot"] += 1
        return cover

    def text(self):
        out = []
        for line in self.lines:
            head = (f"C {line['flush']} {line['last']} {line['replay']} {line['pop']} "
                    f"{line['info']:x} {line['det']:x}")
            lanes = " ".join(f"{valid} {q} {hd} {mag} {lane:x}"
                             for valid, (q, hd, mag, lane)
                             in zip(line["valid"], line["lanes"]))
            out.append(f"{head} {lanes}")
        out.append("E")
        return "\n".join(out) + "\n"


# =============================================================================
# Build, run and parse
# =============================================================================
BUILD_SIZES = (4, 1)
_BINARIES = {}


def _build(ncp):
    return vsim.build("tb_cnp", SOURCES, f"{BUILD_NAME}/ncp{ncp}", params={"NCP": ncp})


def binary(ncp):
    """Testbench binary for NCP processors; both sizes are built together."""
    if not _BINARIES:
        with ThreadPoolExecutor(max_workers=len(BUILD_SIZES)) as pool:
            _BINARIES.update(zip(BUILD_SIZES, pool.map(_build, BUILD_SIZES)))
    return _BINARIES[ncp]


def run_program(name, program, sum_product, alpha, eager):
    OUT.mkdir(parents=True, exist_ok=True)
    program_path = OUT / f"{name}.prog"
    events_path = OUT / f"{name}.events"
    program_path.write_text(program.text())
    code, log = vsim.run(binary(program.ncp),
                         [f"program={program_path}", f"events={events_path}",
                          f"sp={sum_product}", f"alpha={alpha}", f"eager={eager}"],
                         timeout=300)
    (OUT / f"{name}.log").write_text(log)
    assert code == 0, f"tb_cnp failed ({code}):\n{log[-3000:]}"
    assert "program done" in log, log[-3000:]
    assert "%Error" not in log and "Assertion failed" not in log, log[-3000:]
    events = [line.split() for line in events_path.read_text().splitlines()]
    assert events and events[-1][0] == "X", "event log not closed"
    return events


def parse_messages(words, ncp):
    values = [int(word) for word in words]
    assert len(values) == ncp * RES_EDGES
    return [values[k * RES_EDGES:(k + 1) * RES_EDGES] for k in range(ncp)]


# =============================================================================
# Scoreboard
# =============================================================================
class Scoreboard:
    def __init__(self, program, sum_product, alpha):
        self.program = program
        self.ncp = program.ncp
        self.expected = [[row.messages(sum_product, alpha) if row else None
                          for row in layer.rows] for layer in program.layers]
        self.errors = []
        self.status_latency = []
        self.result_latency = []
        self.rows_checked = 0
        self.popped = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(text)

    def check_messages(self, index, messages, where):
        for k, expected in enumerate(self.expected[index]):
            if expected is None:
                continue
            for position, value in expected.items():
                if messages[k][position] != value:
                    self.error(f"{where}: layer {index} cp {k} edge {position}: "
                               f"got {messages[k][position]}, model {value}")

    def epochs(self, stamped):
        """Split layers and stamped log lines at the flushes.

        A flush drops the rows still in flight, so within an epoch the log
        must hold a prefix of the epoch's layers, and every layer completed
        more than CNP_LATENCY_MAX cycles before the flush.
        """
        bounds = [-1] + list(self.program.flush_cycles) + [len(self.program.lines) + 1000]
        for low, high in zip(bounds, bounds[1:]):
            layers = [(i, layer) for i, layer in enumerate(self.program.layers)
                      if low < layer.complete < high]
            lines = [line for line in stamped if low < int(line[1]) < high]
            sure = sum(1 for _, layer in layers
                       if layer.complete + CNP_LATENCY_MAX < high)
            yield layers, lines, sure

    def check_status(self, events):
        stamped = [e for e in events if e[0] == "S"]
        for layers, lines, sure in self.epochs(stamped):
            layers = [(i, layer) for i, layer in layers
                      if any(row is not None for row in layer.rows)]
            sure = min(sure, len(layers))
            if not sure <= len(lines) <= len(layers):
                self.error(f"{len(lines)} status cycles, expected {sure} to {len(layers)}")
            for (index, layer), line in zip(layers, lines):
                self.check_status_line(index, layer, line)

    def check_status_line(self, index, layer, line):
        cycle = int(line[1])
        valid, unsat, info = int(line[2], 16), int(line[3], 16), int(line[4], 16)
        cands = [unpack_cand(int(word, 16)) for word in reversed(line[5:])]
        self.status_latency.append(cycle - layer.complete)
        if info != pack_info(layer.last_info):
            self.error(f"status of layer {index}: info {info:x}")
        for k, row in enumerate(layer.rows):
            want_valid = int(row is not None)
            if (valid >> k) & 1 != want_valid:
                self.error(f"status of layer {index} cp {k}: valid {(valid >> k) & 1}")
                continue
            if row is None:
                continue
            self.rows_checked += 1
            if (unsat >> k) & 1 != row.unsat():
                self.error(f"status of layer {index} cp {k}: unsat {(unsat >> k) & 1}")
            if cands[k] != row.candidate():
                self.error(f"status of layer {index} cp {k}: cand {cands[k]}, "
                           f"expected {row.candidate()}")

    def check_write_phases(self, events):
        seen = 0
        for line in (e for e in events if e[0] == "W"):
            cycle = int(line[1])
            index = self.program.write_owner.get(cycle)
            if index is None:
                self.error(f"write-phase log in cycle {cycle} without a phase")
                continue
            seen += 1
            if int(line[2], 16) != (1 << self.ncp) - 1:
                self.error(f"cycle {cycle}: FIFO head not valid")
            layer = self.program.layers[index]
            if int(line[3]) != int(cycle == layer.complete + WRITE_START + layer.length - 1):
                self.error(f"cycle {cycle}: pop flag")
            self.check_messages(index, parse_messages(line[4:], self.ncp), f"cycle {cycle}")
        if seen != len(self.program.write_owner):
            self.error(f"{seen} write-phase cycles logged, {len(self.program.write_owner)} "
                       "scheduled")

    def check_eager(self, events):
        stamped = [e for e in events if e[0] == "P"]
        for layers, lines, sure in self.epochs(stamped):
            if not sure <= len(lines) <= len(layers):
                self.error(f"{len(lines)} results popped, expected {sure} to {len(layers)}")
            for (index, layer), line in zip(layers, lines):
                self.popped += 1
                self.result_latency.append(int(line[1]) - layer.complete)
                self.check_messages(index, parse_messages(line[2:], self.ncp), f"pop {index}")


def run_case(name, ncp, seed, layers, sum_product, alpha, eager, **kwargs):
    program = Program(ncp, seed, layers, **kwargs)
    events = run_program(name, program, sum_product, alpha, eager)
    board = Scoreboard(program, sum_product, alpha)
    board.check_status(events)
    if eager:
        board.check_eager(events)
    else:
        board.check_write_phases(events)
    report = [f"{name}: {len(program.layers)} layers, {board.rows_checked} rows, "
              f"{len(program.lines)} cycles"]
    if board.status_latency:
        report.append(f"status latency {min(board.status_latency)}.."
                      f"{max(board.status_latency)}")
    if board.result_latency:
        report.append(f"result latency {min(board.result_latency)}.."
                      f"{max(board.result_latency)}")
    cover = program.coverage()
    report.append(" ".join(f"[{key}: {value}]" for key, value in cover.items()))
    (OUT / f"{name}.summary").write_text(", ".join(report) + "\n")
    assert not board.errors, "\n".join(board.errors)
    assert board.rows_checked > 0
    for latency in board.status_latency + board.result_latency:
        assert latency <= CNP_LATENCY_MAX, f"latency {latency} above {CNP_LATENCY_MAX}"
    board.cover = cover
    return board


def assert_covered(board):
    missing = [key for key, value in board.cover.items() if value == 0]
    assert not missing, f"stimulus never reached {missing}"


# =============================================================================
# Tests
# =============================================================================
@pytest.mark.parametrize("alpha", [12, 1, 16, 7])
def test_min_sum(alpha):
    assert_covered(run_case(f"min_sum_a{alpha}", 4, 100 + alpha, 400, 0, alpha, eager=0))


def test_sum_product():
    assert_covered(run_case("sum_product", 4, 201, 600, 1, 12, eager=0))


@pytest.mark.parametrize("sum_product", [0, 1])
def test_latency(sum_product):
    board = run_case(f"latency_sp{sum_product}", 4, 300 + sum_product, 300,
                     sum_product, 9, eager=1, conflict=0.5)
    assert board.popped == 300


def test_back_to_back():
    """Two-slot layers without gaps or conflicts, a row every two cycles."""
    run_case("back_to_back", 4, 401, 300, 1, 12, eager=0, conflict=0.0, gap=0.0,
             slots=(2, 2))


def test_flush():
    """Flushes with results waiting in the FIFO and with rows in flight."""
    run_case("flush", 4, 501, 200, 0, 12, eager=0,
             flushes=[(60, CNP_LATENCY_MAX + 1), (120, 12)])
    rng = random.Random(502)
    flushes = [(index, rng.randint(1, CNP_LATENCY_MAX)) for index in range(20, 400, 25)]
    run_case("flush_in_flight", 4, 503, 400, 1, 12, eager=1, flushes=flushes)


@pytest.mark.parametrize("sum_product", [0, 1])
def test_small_instance(sum_product):
    run_case(f"small_sp{sum_product}", 1, 600 + sum_product, 500, sum_product, 12,
             eager=sum_product)
