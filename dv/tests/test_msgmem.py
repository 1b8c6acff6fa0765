# =============================================================================
# test_msgmem.py : tol_msgmem unit tests against a memory scoreboard
# =============================================================================
"""Drive tb_msgmem with slot programs and check its event log in Python.

The scoreboard is written from the engine contract, not from the RTL. The
posterior memory is modelled in program order: a read returns the last word
written to its variable by an earlier layer, a load or a fix. Message words
read in iteration i return what iteration i-1 wrote for the same slot. Slot
timing (RD_LATENCY, RW_LATENCY, replay order, the wait bound) is checked
from the cycle stamps of the log.
"""

import random
from dataclasses import dataclass, field
from pathlib import Path

import pytest

import vsim

BUILD_NAME = "msgmem"
OUT = vsim.out_dir(BUILD_NAME)

SOURCES = [
    vsim.RTL / "tol_pkg.sv",
    vsim.RTL / "tol_msgmem_pkg.sv",
    vsim.RTL / "tol_fifo.sv",
    vsim.RTL / "tol_ram_1p.sv",
    vsim.RTL / "tol_ram_1r1w.sv",
    vsim.RTL / "tol_rr_arbiter.sv",
    vsim.RTL / "tol_msgmem_arb.sv",
    vsim.RTL / "tol_msgmem_port.sv",
    vsim.RTL / "tol_msgmem_read_mux.sv",
    vsim.RTL / "tol_msgmem_write_mux.sv",
    vsim.RTL / "tol_msgmem_return_mux.sv",
    vsim.RTL / "tol_msgmem_bank.sv",
    vsim.RTL / "tol_msgmem_log.sv",
    vsim.RTL / "tol_msgmem_msg.sv",
    vsim.RTL / "tol_msgmem.sv",
    vsim.RTL / "tol_vnp.sv",
    vsim.TB / "tb_msgmem.sv",
]

# =============================================================================
# Contract constants
# =============================================================================
RW_LATENCY = 40
RD_LATENCY = 6
DONE_LATENCY = 1
VNP_RD_LATENCY = 2
VNP_WR_LATENCY = 2
WAIT_MAX = 63
EPOCH_LOADED = 2
LLR_MAX = 511
MSG_MAX = 127
LLR_W = 10
COLUMN_NONE = 0x7FF

SRC_PRIOR, SRC_COPY0, SRC_COPY1, SRC_BEST = range(4)
OP_SLOT, OP_LOAD, OP_READ, OP_FIX, OP_WAIT, OP_END = range(6)

INFO_FIELDS = [  # slot_info_t, most significant first, with widths
    ("msg_addr", 11), ("slot", 3), ("first_slot", 1), ("last_slot", 1),
    ("meas", 1), ("round", 4), ("group", 6), ("iter_last", 1), ("iter", 8),
    ("epoch", 2), ("run_first", 1), ("copy_best", 1), ("best_src", 2),
]
WORD_W = 34
LANE_W = 31


@dataclass(frozen=True)
class Geometry:
    """Instance sizes of one tol_msgmem build."""

    ncp: int = 32
    n_max: int = 1152
    w_max: int = 12
    g_max: int = 36
    msg_words: int = 1152

    @property
    def nlane(self):
        return 2 * self.ncp

    @property
    def nbank(self):
        return self.nlane

    @property
    def data_words(self):
        return self.n_max * self.w_max // self.nbank

    @property
    def meas_pitch(self):
        return (self.w_max + 1) // 2

    def params(self):
        return {"NCP": self.ncp, "N_MAX": self.n_max, "W_MAX": self.w_max,
                "G_MAX": self.g_max, "MSG_WORDS": self.msg_words}


FULL = Geometry()
SMALL = Geometry(ncp=1, n_max=8, w_max=3, g_max=4, msg_words=64)


# =============================================================================
# Word formats
# =============================================================================
def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_info(info):
    value = 0
    for name, width in INFO_FIELDS:
        value = (value << width) | (info[name] & ((1 << width) - 1))
    return value


def word_fields(word):
    return {"prior": signed(word, LLR_W), "copy0": signed(word >> 10, LLR_W),
            "copy1": signed(word >> 20, LLR_W), "best": (word >> 30) & 1,
            "epoch": (word >> 31) & 3, "det": (word >> 33) & 1}


def make_word(prior, copy0, copy1, best, epoch, det):
    mask = (1 << LLR_W) - 1
    return ((det << 33) | (epoch << 31) | (best << 30) | ((copy1 & mask) << 20)
            | ((copy0 & mask) << 10) | (prior & mask))


def lane_fields(value):
    return {"valid": (value >> 30) & 1, "bank": (value >> 24) & 0x3F,
            "addr": (value >> 15) & 0x1FF, "variable": value & 0x7FFF}


def sat(value, limit):
    return max(-limit, min(limit, value))


@dataclass
class VnpRead:
    """Read stage of one lane, interface 6.1 with the posterior of 6.3/6.4."""

    q: int
    hd: int
    mag: int
    big_q: int
    r_old: int
    acc: int
    first: int
    best_sign: int


def vnp_read(word, msg, info, flooding):
    fields = word_fields(word)
    epoch = info["epoch"]
    prev = (epoch - 1) % 4
    copies = (fields["copy0"], fields["copy1"])
    if flooding:
        current = fields["epoch"] in (prev, epoch) and not info["run_first"]
        value = copies[prev % 2] if current else fields["prior"]
    elif fields["epoch"] == epoch:
        value = copies[epoch % 2]
    elif fields["epoch"] == prev:
        value = copies[prev % 2]
    else:
        value = fields["prior"]
    acc = copies[epoch % 2] if fields["epoch"] == epoch else fields["prior"]
    r_old = 0 if info["run_first"] else msg
    big_q = sat(value - r_old, LLR_MAX)
    best_sign = {SRC_PRIOR: int(fields["prior"] < 0), SRC_COPY0: int(fields["copy0"] < 0),
                 SRC_COPY1: int(fields["copy1"] < 0), SRC_BEST: fields["best"]}[info["best_src"]]
    return VnpRead(q=sat(big_q, MSG_MAX), hd=int(value < 0), mag=min(abs(value), 255),
                   big_q=big_q, r_old=r_old, acc=acc, first=int(fields["epoch"] != epoch),
                   best_sign=best_sign)


def vnp_write(word, read, r_new, info, flooding, beta):
    """New word, damped message and hard-decision change of one lane."""
    fields = word_fields(word)
    damped = sat(read.r_old + (((8 - beta) * (r_new - read.r_old)) >> 3), MSG_MAX)
    if flooding:
        base = fields["prior"] if read.first else read.acc
    else:
        base = read.big_q
    value = sat(base + damped, LLR_MAX)
    copies = [fields["copy0"], fields["copy1"]]
    copies[info["epoch"] % 2] = value
    best = read.best_sign if (read.first and info["copy_best"]) else fields["best"]
    new = make_word(fields["prior"], copies[0], copies[1], best, info["epoch"], fields["det"])
    return new, damped, int((value < 0) != read.hd)


# =============================================================================
# Code and program generation
# =============================================================================
@dataclass
class Layer:
    group: int
    round: int
    slots: list                  # per slot: {lane: variable key}
    index: int = 0               # global index in the program
    dep: int = -1                # latest earlier layer sharing a variable
    extra: int = 0               # hold cycles above the minimum


@dataclass
class Case:
    """One generated program and its expected scoreboard inputs."""

    name: str
    geo: Geometry
    n: int
    m: int
    w: int
    seed: int
    cmap: list = field(default_factory=list)   # check j -> (group, pos)
    lines: list = field(default_factory=list)  # program file lines
    ops: list = field(default_factory=list)    # scoreboard view of the program
    layers: list = field(default_factory=list)
    slots: list = field(default_factory=list)  # global slot list
    hold: int = 0
    flooding: int = 0
    beta: int = 2
    vnp: int = 0

    # addressing of the contract
    def location(self, key):
        geo = self.geo
        if key[0] == "d":
            _, q, t = key
            idx = t * self.n + q
            return idx % geo.nbank, idx // geo.nbank
        _, j, t = key
        g, k = self.cmap[j]
        return 2 * k + (t % 2), geo.data_words + g * geo.meas_pitch + t // 2

    def variable(self, key):
        if key[0] == "d":
            return key[2] * self.n + key[1]
        return self.n * self.w + key[2] * self.m + key[1]


def depends(first, second):
    """Layers (group, round) of one round, or of one group in adjacent rounds."""
    (g1, t1), (g2, t2) = first, second
    return t1 == t2 or (g1 == g2 and abs(t1 - t2) == 1)


class Builder:
    """Random groups of disjoint rows and the programs built from them."""

    DEP_WINDOW = 64

    def __init__(self, name, geo, n, w, rows, seed, conflict="force", hold=1, data_slots=None):
        self.rng = random.Random(seed)
        self.data_slots = data_slots
        self.case = Case(name=name, geo=geo, n=n, m=sum(rows), w=w, seed=seed, hold=hold)
        self.conflict = conflict
        self.groups = []             # per group: list of rows, each a column list
        self.slot_counts = []
        self.group_checks = []
        self.window_iter = 0
        self.cut = False             # the last iteration was stopped early
        self.last_writer = {}        # variable key -> layer index
        self._make_groups(rows)

    # ---------------------------------------------------------------- groups
    def _make_groups(self, rows):
        rng, case, geo = self.rng, self.case, self.case.geo
        checks = list(range(case.m))
        rng.shuffle(checks)
        case.cmap = [(0, 0)] * case.m
        start = 0
        for g, count in enumerate(rows):
            data_slots = self.data_slots[g] if self.data_slots else rng.randint(1, 4)
            columns = self._columns(count, data_slots)
            self.groups.append(columns)
            self.slot_counts.append(data_slots + 1)
            members = checks[start:start + count]
            start += count
            self.group_checks.append(members)
            for k, j in enumerate(members):
                case.cmap[j] = (g, k)
        assert len(self.groups) <= geo.g_max

    def _columns(self, count, data_slots):
        """Rows of one group with disjoint columns, a conflict in every slot."""
        rng, n, nbank = self.rng, self.case.n, self.case.geo.nbank
        free = list(range(n))
        rng.shuffle(free)
        rows = [[COLUMN_NONE] * (2 * data_slots) for _ in range(count)]
        for s in range(data_slots):
            lanes = [(k, 2 * s + p) for k in range(count) for p in range(2)]
            used = [lane for lane in lanes if rng.random() < 0.9 or lane == lanes[0]]
            if self.conflict == "force" and len(used) < 2 and len(lanes) >= 2:
                used = lanes[:2]
            picks = []
            if self.conflict == "force" and len(used) >= 2:
                residue = {}
                for q in free:
                    residue.setdefault(q % nbank, []).append(q)
                pair = next((qs for qs in residue.values() if len(qs) >= 2), [])
                picks = pair[:2]
                for q in picks:
                    free.remove(q)
            for index, (k, column) in enumerate(used):
                if index < len(picks):
                    rows[k][column] = picks[index]
                elif free:
                    rows[k][column] = free.pop()
        return rows

    # ---------------------------------------------------------------- layers
    def layer_slots(self, g, t):
        slots = []
        for s in range(self.slot_counts[g] - 1):
            lanes = {}
            for k, row in enumerate(self.groups[g]):
                for p in range(2):
                    if row[2 * s + p] != COLUMN_NONE:
                        lanes[2 * k + p] = ("d", row[2 * s + p], t)
            slots.append(lanes)
        lanes = {}
        for k, j in enumerate(self.group_checks[g]):
            if t >= 1:
                lanes[2 * k] = ("m", j, t - 1)
            lanes[2 * k + 1] = ("m", j, t)
        slots.append(lanes)
        return slots

    def heavy_layer(self, bank):
        """One data slot with every lane on one bank, then a measurement slot."""
        case = self.case
        keys = []
        for t in range(case.w):
            for q in range(case.n):
                if (t * case.n + q) % case.geo.nbank == bank:
                    keys.append(("d", q, t))
        keys = keys[:case.geo.nlane]
        data = {lane: key for lane, key in enumerate(keys)}
        meas = self.layer_slots(0, 0)[-1]
        return [data, meas]

    def sequence(self, heavy=False, order=None):
        """Layers in random order, or in the order given as (group, round)."""
        case = self.case
        layers = [(g, t, None) for t in range(case.w) for g in range(len(self.groups))]
        self.rng.shuffle(layers)
        if order is not None:
            layers = [(g, t, None) for g, t in order]
        if heavy:
            layers.insert(1, (0, 0, self.heavy_layer(self.rng.randrange(case.geo.nbank))))
        return layers

    # ------------------------------------------------------------ program ops
    def emit_load(self, meas_last=False):
        """Load every data and measurement word of the window.

        A beat leaves a few lanes out and a second beat of the same lanes
        loads them, which checks the lane mask of the load port. Round by
        round, or every data beat ahead of every measurement beat.
        """
        case, geo, rng = self.case, self.case.geo, self.rng
        kinds = [(t, meas, count) for t in range(case.w)
                 for meas, count in ((0, case.n), (1, case.m))]
        if meas_last:
            kinds.sort(key=lambda kind: kind[1])
        for t, meas, count in kinds:
            for base in range(0, count, geo.nlane):
                used = [base + l < count for l in range(geo.nlane)]
                first = [u and rng.random() < 0.9 for u in used]
                rest = [u and not f for u, f in zip(used, first)]
                for lanes in (first, rest):
                    if any(lanes):
                        self._load_beat(meas, t, base, lanes)

    def _load_beat(self, meas, t, base, lanes):
        case, geo, rng = self.case, self.case.geo, self.rng
        prior = [rng.randint(-LLR_MAX, LLR_MAX) for _ in range(geo.nlane)]
        if meas:
            prior = [abs(p) for p in prior]
        det = [rng.randint(0, 1) if meas else 0 for _ in range(geo.nlane)]
        mask = sum(1 << l for l in range(geo.nlane) if lanes[l])
        detmask = sum(det[l] << l for l in range(geo.nlane))
        case.lines.append(f"{OP_LOAD} {meas} {t} {base} {mask:x} {detmask:x} "
                          + " ".join(str(p) for p in prior))
        writes = {}
        for l in range(geo.nlane):
            if lanes[l]:
                key = ("m" if meas else "d", base + l, t)
                writes[key] = make_word(prior[l], prior[l], prior[l], int(prior[l] < 0),
                                        EPOCH_LOADED, det[l])
        case.ops.append(("load", writes))

    def emit_iterations(self, count, sequence, stall=0.0, hold_extra=(0, 0),
                        run_first_at=(), partial=False):
        """Iterations of the layer sequence; a partial one stops without its end."""
        case, rng = self.case, self.rng
        total = sum(len(self._slots_of(entry)) for entry in sequence)
        assert total <= case.geo.msg_words
        for _ in range(count):
            msg_addr = 0
            iteration = self.window_iter
            run_first = int(iteration == 0 or iteration in run_first_at)
            after_cut = bool(run_first and self.cut)
            self.cut = partial
            for place, entry in enumerate(sequence):
                g, t, special = entry
                slots = special if special is not None else self.layer_slots(g, t)
                layer = Layer(group=g, round=t, slots=slots, index=len(case.layers))
                keys = {key for lanes in slots for key in lanes.values()}
                deps = [self.last_writer[key] for key in keys if key in self.last_writer]
                deps += [other.index for other in case.layers[-self.DEP_WINDOW:]
                         if depends((g, t), (other.group, other.round))]
                layer.dep = max(deps, default=-1)
                layer.extra = rng.randint(*hold_extra)
                case.layers.append(layer)
                copy_best = rng.randint(0, 1)
                best_src = rng.randrange(4)
                for s, lanes in enumerate(slots):
                    info = {"msg_addr": msg_addr, "slot": s, "first_slot": int(s == 0),
                            "last_slot": int(s == len(slots) - 1),
                            "meas": int(s == len(slots) - 1), "round": t, "group": g,
                            "iter_last": int(place == len(sequence) - 1 and not partial),
                            "iter": iteration, "epoch": iteration % 4,
                            "run_first": run_first,
                            "copy_best": copy_best, "best_src": best_src}
                    gap = int(total % 2 == 1 and place == len(sequence) - 1
                              and s == len(slots) - 1 and not partial)
                    pause = rng.randint(1, 6) if rng.random() < stall else 0
                    fields = []
                    for l in range(case.geo.nlane):
                        if l in lanes:
                            bank, addr = case.location(lanes[l])
                            fields += [1, bank, addr, case.variable(lanes[l])]
                        else:
                            fields += [0, rng.randrange(case.geo.nbank), rng.randrange(512),
                                       rng.randrange(1 << 15)]
                    case.lines.append(
                        f"{OP_SLOT} {layer.index} {layer.dep} {layer.extra} {pause} {gap} "
                        + " ".join(str(info[name]) for name, _ in INFO_FIELDS) + " "
                        + " ".join(str(v) for v in fields))
                    case.slots.append({"layer": layer.index, "info": info, "lanes": lanes,
                                       "window_iter": iteration, "slot": len(case.slots),
                                       "after_cut": after_cut})
                    msg_addr += 1
                case.ops.append(("layer", layer.index))
                for key in keys:
                    self.last_writer[key] = layer.index
            self.window_iter += 1

    def _slots_of(self, entry):
        g, t, special = entry
        return special if special is not None else self.layer_slots(g, t)

    def emit_wait(self, cycles=120):
        self.case.lines.append(f"{OP_WAIT} {cycles}")

    def emit_readout(self, sources=None):
        case, geo, rng = self.case, self.case.geo, self.rng
        for t in range(case.w):
            for meas, count in ((0, case.n), (1, case.m)):
                for base in range(0, count, geo.nlane):
                    source = rng.randrange(4) if sources is None else rng.choice(sources)
                    case.lines.append(f"{OP_READ} {meas} {t} {base} {source}")
                    case.ops.append(("read", meas, t, base, source))

    def emit_fix(self, count):
        case, rng = self.case, self.rng
        keys = [("d", q, t) for t in range(case.w) for q in range(case.n)]
        keys += [("m", j, t) for t in range(case.w) for j in range(case.m)]
        for key in rng.sample(keys, count):
            bank, addr = case.location(key)
            copy = rng.choice((SRC_COPY0, SRC_COPY1))
            case.lines.append(f"{OP_FIX} {bank} {addr} {copy}")
            case.ops.append(("fix", key, copy))

    def new_window(self):
        self.window_iter = 0
        self.cut = False

    def finish(self):
        self.case.lines.append(f"{OP_END}")
        return self.case


# =============================================================================
# Simulation
# =============================================================================
def write_case(case, folder):
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "program.txt").write_text("\n".join(case.lines) + "\n")
    cmap = [f"{g} {k}" for g, k in case.cmap]
    cmap += ["0 0"] * (max(1, -(-case.m // case.geo.nlane)) * case.geo.nlane - case.m)
    (folder / "cmap.txt").write_text("\n".join(cmap) + "\n")


def run_case(binary, case, max_cycles=2_000_000):
    folder = OUT / case.name
    write_case(case, folder)
    code, text = vsim.run(binary, [
        f"program={folder / 'program.txt'}", f"cmap={folder / 'cmap.txt'}",
        f"events={folder / 'events.txt'}", f"n={case.n}", f"m={case.m}", f"w={case.w}",
        f"hold={case.hold}", f"seed={case.seed}", f"max_cycles={max_cycles}",
        f"flooding={case.flooding}", f"beta={case.beta}", f"vnp={case.vnp}"])
    (folder / "sim.log").write_text(text)
    assert code == 0 and "TB DONE" in text, f"simulation failed:\n{text[-3000:]}"
    assert "%Error" not in text and "Assertion failed" not in text, text[-3000:]
    return Events.parse(folder / "events.txt")


# =============================================================================
# Event log
# =============================================================================
@dataclass
class Events:
    accepts: list = field(default_factory=list)      # (cycle, slot)
    dones: list = field(default_factory=list)        # issue cycle of the last subset
    reads: dict = field(default_factory=dict)        # cycle -> (last, info, lanes)
    replays: dict = field(default_factory=dict)      # cycle -> (last, info, mask)
    writes: dict = field(default_factory=dict)       # cycle -> lanes
    bits: list = field(default_factory=list)         # (cycle, bits)
    fixes: list = field(default_factory=list)        # cycle
    loads: list = field(default_factory=list)        # cycle
    cnp: dict = field(default_factory=dict)          # cycle -> (last, info, det, lanes)
    results: list = field(default_factory=list)      # per layer, [k][edge]
    changed: set = field(default_factory=set)        # cycles of wr_changed

    @classmethod
    def parse(cls, path):
        events = cls()
        for line in Path(path).read_text().splitlines():
            items = line.split()
            if not items:
                continue
            tag, cycle = items[0], int(items[1])
            if tag == "A":
                events.accepts.append((cycle, int(items[2])))
            elif tag == "D":
                events.dones.append(cycle - DONE_LATENCY)
            elif tag == "R":
                lanes = {}
                for index in range(4, len(items), 4):
                    lanes[int(items[index])] = (int(items[index + 1], 16),
                                                signed(int(items[index + 2], 16), 8),
                                                int(items[index + 3], 16))
                events.reads[cycle] = (int(items[2]), int(items[3], 16), lanes)
            elif tag == "P":
                events.replays[cycle] = (int(items[2]), int(items[3], 16), int(items[4], 16))
            elif tag == "V":
                lanes = {}
                for index in range(2, len(items), 3):
                    lanes[int(items[index])] = (int(items[index + 1], 16),
                                                signed(int(items[index + 2], 16), 8))
                events.writes[cycle] = lanes
            elif tag == "B":
                events.bits.append((cycle, int(items[2], 16)))
            elif tag == "F":
                events.fixes.append(cycle)
            elif tag == "L":
                events.loads.append(cycle)
            elif tag == "C":
                lanes = {}
                for index in range(5, len(items), 5):
                    lanes[int(items[index])] = (signed(int(items[index + 1], 16), 8),
                                                int(items[index + 2]), int(items[index + 3], 16),
                                                int(items[index + 4], 16))
                events.cnp[cycle] = (int(items[2]), int(items[3], 16), int(items[4], 16), lanes)
            elif tag == "Q":
                values = [signed(int(v, 16), 8) for v in items[2:]]
                events.results.append(values)
            elif tag == "H":
                events.changed.add(cycle)
            else:
                raise ValueError(f"unknown event line: {line}")
        return events


# =============================================================================
# Scoreboard
# =============================================================================
class Scoreboard:
    """Check one event log against the program and the memory model."""

    def __init__(self, case, events):
        self.case = case
        self.events = events
        self.errors = []
        self.counts = {"slots": 0, "reads": 0, "writes": 0, "messages": 0, "bits": 0,
                       "fixes": 0, "layers": 0}
        self.max_wait = 0
        self.replay_cycle = {}

    def error(self, text):
        if len(self.errors) < 40:
            self.errors.append(text)

    # ----------------------------------------------------------- slot timing
    def slot_reads(self):
        """Split the read log into slots by issue cycle; check each slot."""
        case, events = self.case, self.events
        if len(events.accepts) != len(case.slots) or len(events.dones) != len(case.slots):
            self.error(f"{len(events.accepts)} accepts and {len(events.dones)} dones "
                       f"for {len(case.slots)} slots")
            return None
        per_slot = []
        for (accept, index), done, slot in zip(events.accepts, events.dones, case.slots):
            if index != slot["slot"]:
                self.error(f"slot {index} accepted out of order")
            if done < accept or done - accept > WAIT_MAX:
                self.error(f"slot {index} issued over cycles {accept}..{done}")
            subsets = []
            for cycle in range(accept + RD_LATENCY, done + RD_LATENCY + 1):
                if cycle in events.reads:
                    subsets.append((cycle, *events.reads[cycle]))
            per_slot.append(subsets)
            self.check_slot(slot, accept, done, subsets)
        return per_slot

    def check_slot(self, slot, accept, done, subsets):
        case = self.case
        self.counts["slots"] += 1
        expect_info = pack_info(slot["info"])
        seen = {}
        if not subsets or subsets[0][0] != accept + RD_LATENCY:
            self.error(f"slot {slot['slot']}: first subset not at accept + RD_LATENCY")
        for cycle, last, info, lanes in subsets:
            if info != expect_info:
                self.error(f"slot {slot['slot']} cycle {cycle}: info {info:x} "
                           f"expected {expect_info:x}")
            if last != (cycle == done + RD_LATENCY):
                self.error(f"slot {slot['slot']} cycle {cycle}: subset_last {last}")
            banks = set()
            for l, (_, _, lane) in lanes.items():
                fields = lane_fields(lane)
                if l not in slot["lanes"]:
                    self.error(f"slot {slot['slot']}: lane {l} read but not requested")
                    continue
                bank, addr = case.location(slot["lanes"][l])
                if (fields["bank"], fields["addr"], fields["variable"]) != \
                        (bank, addr, case.variable(slot["lanes"][l])):
                    self.error(f"slot {slot['slot']} lane {l}: lane request {fields}")
                if fields["bank"] in banks:
                    self.error(f"slot {slot['slot']} cycle {cycle}: bank {fields['bank']} "
                               "read twice")
                banks.add(fields["bank"])
                if l in seen:
                    self.error(f"slot {slot['slot']}: lane {l} read twice")
                seen[l] = cycle
                wait = cycle - RD_LATENCY - accept
                self.max_wait = max(self.max_wait, wait)
                if wait > WAIT_MAX:
                    self.error(f"slot {slot['slot']} lane {l} waited {wait} cycles")
        if set(seen) != set(slot["lanes"]):
            self.error(f"slot {slot['slot']}: lanes {sorted(set(slot['lanes']) - set(seen))} "
                       "never read")

    # ---------------------------------------------------------------- replay
    def layer_replays(self, per_slot):
        """Check the write phase of each layer; return the writes per slot.

        The write phase starts RW_LATENCY cycles after the layer's last issue
        and repeats its read phase cycle for cycle, idle cycles included.
        """
        case, events = self.case, self.events
        writes = {}
        layers = {}
        for slot, subsets in zip(case.slots, per_slot):
            layers.setdefault(slot["layer"], []).append((slot, subsets))
        last_end = None
        for layer in sorted(layers):
            self.counts["layers"] += 1
            slots = layers[layer]
            first = events.accepts[slots[0][0]["slot"]][0]
            last = events.dones[slots[-1][0]["slot"]]
            start = last + RW_LATENCY
            end = start + last - first
            if last_end is not None and start <= last_end:
                self.error(f"layer {layer}: write phase at {start} overlaps the one "
                           f"ending at {last_end}")
            expected = {}
            for slot, subsets in slots:
                slot_writes = {}
                for rd_cycle, last_subset, info, lanes in subsets:
                    cycle = start + rd_cycle - RD_LATENCY - first
                    expected[cycle] = (last_subset, info, sum(1 << l for l in lanes))
                    written = events.writes.get(cycle + VNP_WR_LATENCY, {})
                    for l in lanes:
                        self.replay_cycle[(slot["slot"], l)] = cycle
                        if l in written:
                            slot_writes[l] = written[l]
                writes[slot["slot"]] = slot_writes
            for cycle in range(start, end + 1):
                got = events.replays.get(cycle)
                if got != expected.get(cycle):
                    want = expected.get(cycle)
                    self.error(f"layer {layer} cycle {cycle}: replay "
                               f"{self.show(got)} expected {self.show(want)}")
            last_end = end
        replayed = len(events.replays)
        expected_total = sum(len(s) for s in per_slot)
        if replayed != expected_total:
            self.error(f"{replayed} replay cycles, {expected_total} expected")
        return writes

    @staticmethod
    def show(replay):
        if replay is None:
            return "idle"
        return f"(last {replay[0]}, info {replay[1]:x}, lanes {replay[2]:x})"

    # ---------------------------------------------------------------- memory
    def memory(self, per_slot, writes):
        case, events = self.case, self.events
        mem = {}
        messages = {}
        bits = iter(events.bits)
        slots_of = {}
        for slot, subsets in zip(case.slots, per_slot):
            slots_of.setdefault(slot["layer"], []).append((slot, subsets))
        for op in case.ops:
            kind = op[0]
            if kind == "load":
                mem.update(op[1])
            elif kind == "layer":
                for slot, subsets in slots_of[op[1]]:
                    self.layer_slot(slot, subsets, writes.get(slot["slot"], {}), mem, messages)
            elif kind == "fix":
                _, key, copy = op
                fields = word_fields(mem[key])
                value = fields["copy0"] if copy == SRC_COPY0 else fields["copy1"]
                prior = LLR_MAX if value < 0 else -LLR_MAX
                mem[key] = (mem[key] & ~((1 << LLR_W) - 1)) | (prior & ((1 << LLR_W) - 1))
                self.counts["fixes"] += 1
            elif kind == "read":
                _, meas, t, base, source = op
                got = next(bits, None)
                expect = 0
                count = case.m if meas else case.n
                for l in range(case.geo.nlane):
                    if base + l >= count:
                        continue
                    fields = word_fields(mem[("m" if meas else "d", base + l, t)])
                    value = {SRC_PRIOR: fields["prior"] < 0, SRC_COPY0: fields["copy0"] < 0,
                             SRC_COPY1: fields["copy1"] < 0, SRC_BEST: fields["best"]}[source]
                    expect |= int(value) << l
                self.counts["bits"] += 1
                if got is None or got[1] != expect:
                    self.error(f"readout meas {meas} round {t} base {base} source {source}: "
                               f"{'none' if got is None else hex(got[1])} expected {expect:x}")
        if next(bits, None) is not None:
            self.error("more readout answers than requests")
        if len(events.fixes) != self.counts["fixes"]:
            self.error(f"{len(events.fixes)} fix_done pulses for {self.counts['fixes']} fixes")

    def layer_slot(self, slot, subsets, written, mem, messages):
        address = (slot["info"]["msg_addr"], slot["window_iter"])
        previous = messages.get((address[0], address[1] - 1))
        for _, _, _, lanes in subsets:
            for l, (word, msg, _) in lanes.items():
                key = slot["lanes"].get(l)
                if key is None:
                    continue
                self.counts["reads"] += 1
                if key not in mem:
                    self.error(f"slot {slot['slot']} lane {l}: read of {key} never loaded")
                elif word != mem[key]:
                    self.error(f"slot {slot['slot']} lane {l} {key}: word {word:09x} "
                               f"expected {mem[key]:09x}")
                # the first iteration of a run after a cut does not use R_old
                if previous is not None and l in previous and not slot["after_cut"]:
                    self.counts["messages"] += 1
                    if msg != previous[l]:
                        self.error(f"slot {slot['slot']} lane {l}: message {msg} expected "
                                   f"{previous[l]}")
        words = {}
        for l, key in slot["lanes"].items():
            if l not in written:
                self.error(f"slot {slot['slot']} lane {l}: no write")
                continue
            mem[key] = written[l][0]
            words[l] = written[l][1]
            self.counts["writes"] += 1
        messages[address] = words

    # ------------------------------------------------------------- tol_vnp
    def vnp(self, per_slot):
        """Check the tol_cnp side and every new word against 6.1, 6.3, 6.4."""
        case, events = self.case, self.events
        layers = sorted({slot["layer"] for slot in case.slots})
        if len(events.results) != len(layers):
            self.error(f"{len(events.results)} result sets for {len(layers)} layers")
            return
        result_of = dict(zip(layers, events.results))
        edges = len(events.results[0]) // case.geo.ncp
        expect_changed = set()
        for slot, subsets in zip(case.slots, per_slot):
            info = slot["info"]
            result = result_of[slot["layer"]]
            for rd_cycle, last, packed, lanes in subsets:
                cnp = events.cnp.get(rd_cycle + VNP_RD_LATENCY)
                det = 0
                for l, (word, _, _) in lanes.items():
                    if l % 2 and info["meas"]:
                        det |= word_fields(word)["det"] << (l // 2)
                if cnp is None or cnp[:3] != (last, packed, det) or set(cnp[3]) != set(lanes):
                    self.error(f"slot {slot['slot']} cycle {rd_cycle}: check processor side "
                               f"{cnp if cnp is None else cnp[:3]}")
                    continue
                for l, (word, msg, lane) in lanes.items():
                    read = vnp_read(word, msg, info, case.flooding)
                    if cnp[3][l] != (read.q, read.hd, read.mag, lane):
                        self.error(f"slot {slot['slot']} lane {l}: q, hd, mag {cnp[3][l][:3]} "
                                   f"expected {(read.q, read.hd, read.mag)}")
                    r_new = result[(l // 2) * edges + 2 * info["slot"] + l % 2]
                    word_new, damped, changed = vnp_write(word, read, r_new, info,
                                                          case.flooding, case.beta)
                    cycle = self.replay_cycle.get((slot["slot"], l), -100) + VNP_WR_LATENCY
                    got = events.writes.get(cycle, {}).get(l)
                    self.counts["vnp"] = self.counts.get("vnp", 0) + 1
                    if got != (word_new, damped):
                        self.error(f"slot {slot['slot']} lane {l}: new word {got} expected "
                                   f"({word_new:09x}, {damped})")
                    if changed and not case.flooding:
                        expect_changed.add(cycle)
        if events.changed != expect_changed:
            extra = sorted(events.changed - expect_changed)[:5]
            missing = sorted(expect_changed - events.changed)[:5]
            self.error(f"wr_changed differs: extra {extra}, missing {missing}")

    # ------------------------------------------------------------ load rate
    def load_rate(self):
        """The data beats ahead of the first measurement beat go in one a cycle.

        Data beats of 64 consecutive variables never share a bank, so the load
        port must take them back to back while the arbiter is idle.
        """
        kinds = [int(line.split()[1]) for line in self.case.lines
                 if line.split()[0] == str(OP_LOAD)]
        loads = self.events.loads
        if len(loads) != len(kinds):
            self.error(f"{len(loads)} load beats taken for {len(kinds)} sent")
            return
        lead = kinds.index(1) if 1 in kinds else len(kinds)
        for index in range(1, lead):
            if loads[index] != loads[index - 1] + 1:
                self.error(f"data load beat {index} taken at cycle {loads[index]}, "
                           f"{loads[index] - loads[index - 1]} cycles after the one before")
        self.counts["back-to-back loads"] = max(lead - 1, 0)

    def run(self):
        self.load_rate()
        per_slot = self.slot_reads()
        if per_slot is None:
            return self
        writes = self.layer_replays(per_slot)
        self.memory(per_slot, writes)
        if self.case.vnp:
            self.vnp(per_slot)
        return self


# =============================================================================
# Cases
# =============================================================================
def make_case(name, seed, rows, geo=FULL, n=1152, w=4, iterations=3, stall=0.0,
              hold_extra=(0, 0), heavy=False, odd=None, fixes=16, flooding=0, beta=2, vnp=0,
              hold=1, data_slots=None, order=None, abort=False, meas_last=False, settle=True,
              restart=False):
    """Two windows: load, decode, readout, fix, readout, then load and decode again.

    Without settle the first slot of a window follows its last load beat at
    once. With restart the first window's run is cut after the first layers
    whose slot count is odd and a new run of two iterations follows at once.
    """
    builder = Builder(name, geo, n, w, rows, seed, hold=hold, data_slots=data_slots)
    case = builder.case
    case.flooding, case.beta, case.vnp = flooding, beta, vnp
    sequence = builder.sequence(heavy=heavy, order=order)
    if odd is not None:
        total = sum(len(builder._slots_of(entry)) for entry in sequence)
        if total % 2 != odd:
            sequence = _flip_parity(builder, sequence)
    builder.emit_load(meas_last)
    if settle:
        builder.emit_wait()
    builder.emit_iterations(iterations, sequence, stall=stall, hold_extra=hold_extra,
                            run_first_at=(2,))
    if abort:
        # an iteration stopped after two layers, so the next window's first
        # read finds the read-ahead on another slot
        builder.emit_iterations(1, sequence[:2], stall=stall, partial=True)
    if restart:
        layers = next(k for k in range(1, len(sequence))
                      if sum(len(builder._slots_of(entry)) for entry in sequence[:k]) % 2)
        builder.emit_iterations(1, sequence[:layers], stall=stall, partial=True)
        builder.emit_iterations(2, sequence, stall=stall, hold_extra=hold_extra,
                                run_first_at=(builder.window_iter,))
    builder.emit_wait()
    builder.emit_readout()
    builder.emit_fix(fixes)
    builder.emit_wait(20)
    builder.emit_readout(sources=[SRC_PRIOR])
    builder.new_window()
    builder.emit_load(meas_last)
    if settle:
        builder.emit_wait()
    builder.emit_iterations(2, sequence, stall=stall, hold_extra=hold_extra)
    builder.emit_wait()
    builder.emit_readout()
    return builder.finish(), sum(len(builder._slots_of(entry)) for entry in sequence)


def _flip_parity(builder, sequence):
    """Drop one layer with an odd slot count, which flips the iteration parity."""
    for index, entry in enumerate(sequence):
        if entry[2] is None and len(builder._slots_of(entry)) % 2:
            return sequence[:index] + sequence[index + 1:]
    raise ValueError("no layer with an odd slot count to drop")


def compiled_order(groups, rounds):
    """Layer order p(g, t) = t + W ((g + t) mod G) of the table compiler, G >= 3."""
    place = {(g, t): t + rounds * ((g + t) % groups) for g in range(groups) for t in range(rounds)}
    return sorted(place, key=place.get)


FULL_CASES = {
    # every data slot has a bank conflict, even slot count, tight holds
    "conflict_even": dict(seed=11, rows=[32, 30, 28], odd=0),
    # odd slot count per iteration, so every iteration has the idle cycle
    "conflict_odd": dict(seed=12, rows=[32, 31, 29], odd=1),
    # random stalls and odd and even hold lengths
    "stalls_holds": dict(seed=13, rows=[32, 20, 25, 32], stall=0.3, hold_extra=(0, 5),
                         abort=True),
    # one slot with all 64 lanes on one bank: 64 subsets, wait bound 63
    "heavy": dict(seed=14, rows=[32, 32], heavy=True),
    # many short layers: replays back to back, odd slot count
    "short_layers": dict(seed=15, rows=[8, 6, 4, 7, 5, 3], n=256, w=6, odd=1),
    # short iterations at full rate in the compiled order: a layer's first read
    # follows its previous write phase closely, so message words are read
    # ahead before their writes land
    "full_rate": dict(seed=18, rows=[32, 32, 32], w=3, data_slots=[2, 1, 2], iterations=8,
                      order=compiled_order(3, 3), vnp=1, beta=4),
    # a one-round window of two groups: the read-ahead fetches the first pair
    # of the next iteration before the write phase of this one
    "one_round": dict(seed=19, rows=[32, 30], w=1, data_slots=[2, 1], iterations=8, vnp=1,
                      beta=6),
    # slots right behind the loads of a window, whose measurement beats come
    # last and put 32 lanes on each of two banks, so several beats still
    # wait in the port when the first slots, which read the last round,
    # arrive
    "loads_then_slots": dict(seed=20, rows=[2] * 32, n=256, w=4, data_slots=[1] * 32,
                             iterations=2, meas_last=True, settle=False,
                             order=[(g, t) for t in (3, 0, 1, 2) for g in range(32)]),
    # iterations at full rate in the compiled order, where the last pair of
    # an iteration (even slot count) or its lone last word (odd) can wait in
    # the write buffer behind a read-ahead fetch while the next iteration
    # writes its slot 0
    "follow_even": dict(seed=107, rows=[2, 2, 2], n=64, w=12, data_slots=[1, 2, 3], odd=0,
                        order=compiled_order(3, 12), fixes=2, stall=0.05),
    "follow_odd": dict(seed=4, rows=[2, 2, 2], n=64, w=11, data_slots=[2, 1, 1], odd=1,
                       order=compiled_order(3, 11), fixes=2, stall=0.05, hold=0),
    # the same with a run cut in mid-iteration after the first word of a pair
    # and a restart right behind it
    "follow_restart": dict(seed=105, rows=[2] * 5, n=64, w=11, data_slots=[1, 2, 3, 3, 2],
                           iterations=4, order=compiled_order(5, 11), fixes=2, hold=0,
                           restart=True),
    # tol_vnp on the write side, layered and flooding
    "vnp_layered": dict(seed=16, rows=[32, 29, 31], vnp=1, beta=3, stall=0.1),
    "vnp_flooding": dict(seed=17, rows=[30, 32, 27], vnp=1, beta=5, flooding=1, odd=1),
}

SMALL_CASES = {
    # one check processor, two banks: tiny iterations where holds dominate
    "small_even": dict(seed=21, rows=[1, 1, 1], geo=SMALL, n=8, w=3, odd=0, fixes=4),
    "small_odd": dict(seed=22, rows=[1, 1, 1, 1], geo=SMALL, n=8, w=3, odd=1, fixes=4,
                      stall=0.3, hold_extra=(0, 3), abort=True),
    "small_vnp": dict(seed=23, rows=[1, 1], geo=SMALL, n=8, w=3, vnp=1, beta=1, fixes=4,
                      iterations=6),
    # the table of the posterior pipeline model: 3 qubits, 3 rounds, groups of
    # 3 and 2 slots, 15 slots an iteration, order A0 B1 A2 B0 A1 B2
    "small_model_table": dict(seed=24, rows=[1, 1], geo=SMALL, n=3, w=3, data_slots=[2, 1],
                              order=[(0, 0), (1, 1), (0, 2), (1, 0), (0, 1), (1, 2)],
                              iterations=8, vnp=1, beta=3, fixes=4),
    # one layer an iteration, odd slot count
    "small_one_layer": dict(seed=26, rows=[1], geo=SMALL, n=8, w=1, data_slots=[2],
                            iterations=8, vnp=1, beta=2, fixes=2),
    "small_one_layer_even": dict(seed=27, rows=[1], geo=SMALL, n=8, w=1, data_slots=[3],
                                 iterations=8, stall=0.3, fixes=2),
    "small_model_stalls": dict(seed=25, rows=[1, 1], geo=SMALL, n=3, w=3, data_slots=[2, 1],
                               order=[(0, 0), (1, 1), (0, 2), (1, 0), (0, 1), (1, 2)],
                               iterations=8, stall=0.2, hold_extra=(0, 2), fixes=4),
}


@pytest.fixture(scope="module")
def binary():
    return vsim.build("tb_msgmem", SOURCES, BUILD_NAME, params=FULL.params())


@pytest.fixture(scope="module")
def small_binary():
    return vsim.build("tb_msgmem", SOURCES, f"{BUILD_NAME}/small", params=SMALL.params())


def check_case(binary, name, settings):
    case, total = make_case(name, **settings)
    board = Scoreboard(case, run_case(binary, case)).run()
    summary = ", ".join(f"{k} {v}" for k, v in board.counts.items())
    print(f"{name}: {total} slots an iteration, {summary}, longest wait {board.max_wait}")
    assert not board.errors, "\n".join(board.errors)
    assert board.counts["reads"] > 0 and board.counts["writes"] > 0
    assert board.counts["messages"] > 0 and board.counts["bits"] > 0
    assert board.counts["back-to-back loads"] > 0
    if case.vnp:
        assert board.counts.get("vnp", 0) > 0


@pytest.mark.parametrize("name", sorted(FULL_CASES))
def test_msgmem(binary, name):
    """Reads, replays, messages, load, readout and fix against the scoreboard."""
    check_case(binary, name, FULL_CASES[name])


@pytest.mark.parametrize("name", sorted(SMALL_CASES))
def test_msgmem_small(small_binary, name):
    """The same checks on the small instance used for proofs."""
    check_case(small_binary, name, SMALL_CASES[name])
