# =============================================================================
# compiler.py : table compiler for the belief-propagation engines
# =============================================================================
"""Compile one check matrix into the tables of one engine.

A table of type p (0 X, 1 Z) is built from ``code.h(p)`` and
``code.masks(p)`` for a window of W rounds committing C rounds. The steps
are listed below in the order they run.

Groups
    The checks are split into groups of at most NCP rows whose data columns
    are pairwise disjoint, using as few groups as the search finds. A greedy
    DSatur colouring gives an upper bound. Integer programs (SciPy HiGHS)
    then try every smaller group count down to the lower bound
    max(ceil(M / NCP), largest column weight). The row at position k of a
    group is processed by check processor k on lanes 2k and 2k + 1.

Slots
    A group whose heaviest row has weight w uses S = ceil(w / 2) data slots
    and one measurement slot, so ``slots[g] = S + 1`` (2 to 5). Data slot s
    of row k carries the row's compiled columns 2s (lane 2k) and 2s + 1
    (lane 2k + 1). Unused lanes hold ``COLUMN_NONE`` (0x7FF).

Banks
    Data variable (q, t) lives in bank (tN + q) mod NBANK. All rows of a
    layer share t, so the lanes of a data slot are conflict free exactly when
    their q mod NBANK differ. An integer program assigns every column of a
    group to a slot. It minimises the largest bank multiplicity first and the
    sum of the per-slot multiplicities second, and a slot then takes as many
    cycles as its multiplicity. ``order="conflict"`` instead requires a bank
    conflict in every data slot, with at most two lanes on one bank. ``order="natural"`` keeps the columns in
    ascending order without optimisation. A solve that reaches the time
    limit keeps its best solution, which can differ between runs. The
    registered codes solve to optimality well inside the limit.

Layer sequence
    A layer is (group g, round t). Layers of the same round, and layers of
    the same group in adjacent rounds, are dependent. The G * W layers are
    ordered to maximise the smallest cyclic position distance between
    dependent layers. For G >= 3 the order p(g, t) = t + W((g + t) mod G)
    reaches the bound W set by the G layers of one round. Other group counts
    use a depth-first search.

Timing
    ``simulate`` replays the sequencer rules over several iterations. Each
    data slot takes its bank multiplicity in cycles and the measurement slot
    one cycle. A read phase may not end before the previous read end plus the
    previous read length (padding). The write phase of a layer starts LAT
    cycles after its read end and lasts as long as its read phase, and a
    layer dependent on an earlier layer starts reading only once that write
    phase has ended (stall). An iteration whose slot count is odd gets one
    idle cycle before its last slot, so the last layer's read phase, its
    write phase and the padding of the next layer are one cycle longer. The
    steady-state iteration length goes to CFG_COST.

Test options
    ``order="conflict"`` gives a table with a bank conflict in every data
    slot. A table with a scrambled physical check order is compiled from
    ``codes.permute_checks(code)``, and the stimulus must then be generated
    from the same renamed code (ancilla sigmas through
    ``codes.permute_sigma``).

``Table`` fields are documented on the class. ``Params`` holds every size
limit, so small instances only change the parameters.
"""

from __future__ import annotations

import math
from dataclasses import dataclass, field, replace

import numpy as np
from scipy.optimize import Bounds, LinearConstraint, milp
from scipy.sparse import lil_matrix

from . import codes as codes_module

COLUMN_NONE = 0x7FF
CHECK_NONE = 0x3FF


# =============================================================================
# Parameters
# =============================================================================

@dataclass(frozen=True)
class Params:
    """Size limits and timing constants of one decoder instance."""

    NCP: int = 32
    NBANK: int = 64
    N_MAX: int = 1152
    M_MAX: int = 576
    G_MAX: int = 36
    K_MAX: int = 64
    W_MIN: int = 2
    W_MAX: int = 12
    ROW_COLS_MAX: int = 8
    MSG_WORDS_MAX: int = 1152
    LAT: int = 40
    ZERO_COST: int = 256

    @property
    def MASK_WORDS(self) -> int:
        """64-bit words per logical mask in the mask table."""
        return -(-self.N_MAX // 64)

    @classmethod
    def small(cls, **overrides) -> "Params":
        """Small instance of the lint and proof builds (8-qubit codes).

        NCP = 1, NBANK = 2, N_MAX = 8, M_MAX = 8, G_MAX = 4, K_MAX = 4,
        W_MAX = 3 and 64 message words. The Z side of cube8 needs six groups
        at NCP = 1, so it does not fit.
        """
        base = dict(NCP=1, NBANK=2, N_MAX=8, M_MAX=8, G_MAX=4, K_MAX=4,
                    W_MAX=3, MSG_WORDS_MAX=64)
        base.update(overrides)
        return cls(**base)

    def with_(self, **overrides) -> "Params":
        return replace(self, **overrides)


class TableError(ValueError):
    """The code does not fit the limits of the instance."""


# =============================================================================
# Table container
# =============================================================================

@dataclass
class Timing:
    """Sequencer replay of one layer sequence, cycles per iteration."""

    cycles: int          # steady-state iteration length
    first: int           # first iteration, nothing in flight before it
    stall: int           # dependency stall cycles in the steady state
    padding: int         # read-end padding cycles in the steady state
    idle: int            # odd slot count idle cycle, 0 or 1
    read: int            # sum of layer read lengths
    lengths: list = field(default_factory=list)


@dataclass
class Table:
    """Compiled tables of one engine.

    ``groups[g]`` lists the physical checks of group g in position order.
    ``columns[g][k]`` holds ROW_COLS_MAX compiled columns of the row at
    position k (``COLUMN_NONE`` where unused). ``slot_cycles[g]`` gives the
    largest bank multiplicity of every data slot. ``layers`` lists
    (group, round) in sequence order. ``check_group`` and ``check_pos`` map a
    physical check to its group and position.
    """

    ptype: int
    code_name: str
    n: int
    m: int
    k: int
    w: int
    c: int
    h: np.ndarray
    masks: np.ndarray
    groups: list
    slots: list
    columns: list
    slot_cycles: list
    layers: list
    check_group: np.ndarray
    check_pos: np.ndarray
    min_distance: int
    timing: Timing
    params: Params
    order: str = "balanced"

    @property
    def g(self) -> int:
        return len(self.groups)

    def read_cycles(self, group) -> int:
        """Read length of a layer of this group, measurement slot included."""
        return int(sum(self.slot_cycles[group])) + 1

    def slot_banks(self, group, slot, t=0):
        """Banks hit by the lanes of one data slot in round t (used lanes)."""
        banks = []
        for row in self.columns[group]:
            for column in row[2 * slot:2 * slot + 2]:
                if column != COLUMN_NONE:
                    banks.append((t * self.n + column) % self.params.NBANK)
        return banks

    def sequence(self, rounds=None):
        """Layer sequence of a window of the given length (default W)."""
        rounds = self.w if rounds is None else rounds
        return [(g, t) for g, t in self.layers if t < rounds]

    def distance(self, rounds=None) -> int:
        return min_distance(self.sequence(rounds))

    def timing_for(self, rounds=None, lat=None) -> Timing:
        """Replay the sequencer for a window of the given length."""
        lat = self.params.LAT if lat is None else lat
        return simulate(self.sequence(rounds),
                        [self.read_cycles(g) for g in range(self.g)],
                        self.slots, lat)


# =============================================================================
# Groups
# =============================================================================

def _conflicts(h):
    overlap = h.astype(np.int64) @ h.T.astype(np.int64)
    np.fill_diagonal(overlap, 0)
    return overlap > 0


def _dsatur(adjacent, ncp):
    count = adjacent.shape[0]
    colour = np.full(count, -1)
    sizes = []
    degree = adjacent.sum(axis=1)
    for _ in range(count):
        best = None
        for row in range(count):
            if colour[row] >= 0:
                continue
            seen = len({colour[x] for x in np.flatnonzero(adjacent[row])
                        if colour[x] >= 0})
            key = (seen, degree[row], -row)
            if best is None or key > best[0]:
                best = (key, row)
        row = best[1]
        used = {colour[x] for x in np.flatnonzero(adjacent[row])}
        for choice in range(len(sizes) + 1):
            if choice == len(sizes):
                sizes.append(0)
            if choice not in used and sizes[choice] < ncp:
                break
        colour[row] = choice
        sizes[choice] += 1
    return colour


def _colour_ilp(h, ncp, count, time_limit):
    rows, cols = h.shape
    nvar = rows * count
    index = lambda r, g: r * count + g
    matrix = lil_matrix((rows + cols * count + count, nvar))
    lower = []
    upper = []
    line = 0
    for r in range(rows):
        for g in range(count):
            matrix[line, index(r, g)] = 1
        lower.append(1)
        upper.append(1)
        line += 1
    for column in range(cols):
        members = np.flatnonzero(h[:, column])
        for g in range(count):
            for r in members:
                matrix[line, index(r, g)] = 1
            lower.append(0)
            upper.append(1)
            line += 1
    for g in range(count):
        for r in range(rows):
            matrix[line, index(r, g)] = 1
        lower.append(0)
        upper.append(ncp)
        line += 1
    low = np.zeros(nvar)
    low[index(0, 0)] = 1
    result = milp(np.zeros(nvar), integrality=np.ones(nvar),
                  bounds=Bounds(low, np.ones(nvar)),
                  constraints=LinearConstraint(matrix.tocsr(), lower, upper),
                  options={"time_limit": time_limit})
    if result.x is None:
        return None
    solution = np.round(result.x).reshape(rows, count)
    return solution.argmax(axis=1)


def group_rows(h, ncp, time_limit=5.0):
    """Partition the rows of h into column-disjoint groups of <= ncp rows.

    The smallest group count found is kept, and the rows are then spread as
    evenly as the search allows, because a full group leaves no spare banks
    for the column order. Returns a list of sorted row lists.
    """
    rows = h.shape[0]
    adjacent = _conflicts(h)
    colour = _dsatur(adjacent, ncp)
    best = int(colour.max()) + 1
    bound = max(-(-rows // ncp), int(h.sum(axis=0).max(initial=1)))
    for count in range(bound, best):
        trial = _colour_ilp(h, ncp, count, time_limit)
        if trial is not None:
            colour = trial
            best = count
            break

    even = -(-rows // best)
    if even < int(np.bincount(colour).max()):
        trial = _dsatur(adjacent, even)
        if int(trial.max()) + 1 > best:
            trial = _colour_ilp(h, even, best, time_limit)
        if trial is not None:
            colour = trial

    groups = [sorted(np.flatnonzero(colour == g).tolist()) for g in range(best)]
    return [group for group in groups if group]


# =============================================================================
# Slots and banks
# =============================================================================

def _slot_ilp(rows, data_slots, nbank, conflict, time_limit):
    entries = [(k, column) for k, row in enumerate(rows) for column in row]
    count = len(entries)
    residues = {}
    for e, (_, column) in enumerate(entries):
        residues.setdefault(column % nbank, []).append(e)
    shared = [r for r, members in residues.items() if len(members) > 1]
    if not entries:
        return [[[] for _ in range(data_slots)] for _ in rows]
    if conflict and not shared:
        return None

    # variable layout: x[e, s], m[s], m_max, z[r, s]
    m_base = count * data_slots
    top = m_base + data_slots
    z_base = top + 1
    nvar = z_base + (len(shared) * data_slots if conflict else 0)

    def x(e, s):
        return e * data_slots + s

    lines = []

    def add(coefficients, lower, upper):
        lines.append((coefficients, lower, upper))

    # one slot per column, two columns per row and slot
    for e in range(count):
        add({x(e, s): 1 for s in range(data_slots)}, 1, 1)
    for k in range(len(rows)):
        members = [e for e, entry in enumerate(entries) if entry[0] == k]
        for s in range(data_slots):
            add({x(e, s): 1 for e in members}, 0, 2)

    # bank multiplicity per slot
    for members in residues.values():
        for s in range(data_slots):
            coefficients = {x(e, s): 1 for e in members}
            coefficients[m_base + s] = -1
            add(coefficients, -np.inf, 0)
    for s in range(data_slots):
        add({m_base + s: 1, top: -1}, -np.inf, 0)

    # slots are interchangeable, so order them by multiplicity
    for s in range(data_slots - 1):
        add({m_base + s: 1, m_base + s + 1: -1}, -np.inf, 0)

    # forced conflict per slot
    if conflict:
        for s in range(data_slots):
            pick = {}
            for i, r in enumerate(shared):
                z = z_base + i * data_slots + s
                coefficients = {x(e, s): -1 for e in residues[r]}
                coefficients[z] = 2
                add(coefficients, -np.inf, 0)
                pick[z] = 1
            add(pick, 1, np.inf)

    matrix = lil_matrix((len(lines), nvar))
    lower = []
    upper = []
    for line, (coefficients, low, high) in enumerate(lines):
        for var, value in coefficients.items():
            matrix[line, var] = value
        lower.append(low)
        upper.append(high)

    # bounds and objective
    objective = np.zeros(nvar)
    low = np.zeros(nvar)
    high = np.ones(nvar)
    low[m_base:top + 1] = 1
    high[m_base:top + 1] = 2 if conflict else nbank
    low[top] = -(-max(len(m) for m in residues.values()) // data_slots)
    if not conflict:
        objective[m_base:top] = 1
        objective[top] = data_slots * nbank + 1

    result = milp(objective, integrality=np.ones(nvar),
                  bounds=Bounds(low, high),
                  constraints=LinearConstraint(matrix.tocsr(), lower, upper),
                  options={"time_limit": time_limit})
    if result.x is None:
        return None
    choice = np.round(result.x[:m_base]).reshape(count, data_slots)
    placed = [[[] for _ in range(data_slots)] for _ in rows]
    for e, (k, column) in enumerate(entries):
        placed[k][int(choice[e].argmax())].append(column)
    return placed


def _natural(rows, data_slots):
    placed = []
    for row in rows:
        slots = [sorted(row)[2 * s:2 * s + 2] for s in range(data_slots)]
        placed.append(slots)
    return placed


def _multiplicity(placed, slot, nbank):
    counts = {}
    for slots in placed:
        for column in slots[slot]:
            counts[column % nbank] = counts.get(column % nbank, 0) + 1
    return max(counts.values(), default=1)


def order_columns(h, group, data_slots, params, order="balanced",
                  time_limit=10.0):
    """Compiled columns of every row of a group and the slot cycle counts."""
    rows = [np.flatnonzero(h[j]).tolist() for j in group]
    placed = None
    if order == "natural":
        placed = _natural(rows, data_slots)
    elif order in ("balanced", "conflict"):
        placed = _slot_ilp(rows, data_slots, params.NBANK,
                           order == "conflict", time_limit)
        if placed is None and order == "conflict":
            raise TableError("no column order gives a conflict in every slot")
        if placed is None:
            placed = _natural(rows, data_slots)
    else:
        raise ValueError(f"unknown column order {order!r}")

    columns = []
    for slots in placed:
        row = []
        for s in range(data_slots):
            pair = sorted(slots[s]) + [COLUMN_NONE] * (2 - len(slots[s]))
            row += pair
        row += [COLUMN_NONE] * (params.ROW_COLS_MAX - len(row))
        columns.append(row)
    cycles = [_multiplicity(placed, s, params.NBANK) for s in range(data_slots)]
    return columns, cycles


# =============================================================================
# Layer sequence
# =============================================================================

def dependent(first, second) -> bool:
    """Layers (g, t) that share variables, a layer included with itself."""
    (g0, t0), (g1, t1) = first, second
    return t0 == t1 or (g0 == g1 and abs(t0 - t1) == 1)


def min_distance(sequence) -> int:
    """Smallest cyclic position distance between two dependent layers."""
    length = len(sequence)
    best = length
    for i in range(length):
        for j in range(i + 1, length):
            if dependent(sequence[i], sequence[j]):
                gap = j - i
                best = min(best, gap, length - gap)
    return best


def _distance_bound(groups, rounds):
    if groups == 1:
        return max(1, rounds // 2)
    if groups == 2:
        return max(1, rounds - 1)
    return rounds


def _structured(groups, rounds):
    length = groups * rounds
    if groups == 1:
        best = None
        for step in range(1, rounds):
            if math.gcd(step, rounds) != 1:
                continue
            position = {(0, t): (t * step) % rounds for t in range(rounds)}
            sequence = sorted(position, key=position.get)
            distance = min_distance(sequence)
            if best is None or distance > best[0]:
                best = (distance, sequence)
        return best[1] if best else [(0, t) for t in range(rounds)]
    position = {(g, t): (t + rounds * ((g + t) % groups)) % length
                for g in range(groups) for t in range(rounds)}
    return sorted(position, key=position.get)


def _search(groups, rounds, target, node_limit):
    layers = [(g, t) for t in range(rounds) for g in range(groups)]
    length = len(layers)
    sequence = [layers[0]]
    used = {layers[0]}
    nodes = 0

    def fits(layer):
        place = len(sequence)
        for back in range(max(0, place - target + 1), place):
            if dependent(layer, sequence[back]):
                return False
        for front in range(0, max(0, place + target - length)):
            if dependent(layer, sequence[front]):
                return False
        return True

    def walk():
        nonlocal nodes
        if len(sequence) == length:
            return True
        nodes += 1
        if nodes > node_limit:
            return False
        last_seen = {}
        for place, (g, t) in enumerate(sequence):
            last_seen[t] = place
        candidates = [layer for layer in layers
                      if layer not in used and fits(layer)]
        candidates.sort(key=lambda layer: (last_seen.get(layer[1], -1),
                                           layer[1], layer[0]))
        for layer in candidates:
            sequence.append(layer)
            used.add(layer)
            if walk():
                return True
            sequence.pop()
            used.discard(layer)
        return False

    return list(sequence) if walk() else None


def layer_sequence(groups, rounds, node_limit=20000):
    """Order the layers to maximise the dependent-layer distance.

    Returns (sequence, distance) with sequence a list of (group, round).
    """
    best = _structured(groups, rounds)
    distance = min_distance(best)
    for target in range(_distance_bound(groups, rounds), distance, -1):
        found = _search(groups, rounds, target, node_limit)
        if found is not None:
            return found, min_distance(found)
    return best, distance


# =============================================================================
# Sequencer timing
# =============================================================================

def simulate(sequence, read_cycles, slots, lat, iterations=8,
             limit=64) -> Timing:
    """Replay the sequencer over several iterations of one layer sequence.

    ``read_cycles[g]`` and ``slots[g]`` give the read length and the slot
    count of a layer of group g. At least ``iterations`` iterations are
    replayed, and more (up to ``limit``) until the last three lengths agree.
    The steady-state figures are taken from the last iteration.
    """
    total_slots = sum(slots[g] for g, _ in sequence)
    idle = total_slots % 2
    write_end = {}
    starts = []
    prev_end = 0
    prev_length = 0
    stall = padding = 0
    iteration = 0
    while True:
        if iteration >= iterations + 1:
            tail = np.diff(starts[-4:])
            if len(set(tail.tolist())) == 1:
                break
            if iteration >= limit:
                raise RuntimeError("sequencer replay has no steady state")
        stall = padding = 0
        for place, layer in enumerate(sequence):
            length = read_cycles[layer[0]]
            if place == len(sequence) - 1:
                length += idle
            earliest = prev_end
            padded = max(earliest, prev_end + prev_length - length)
            ready = max((end for other, end in write_end.items()
                         if dependent(layer, other)), default=0)
            start = max(padded, ready)
            padding += padded - earliest
            stall += start - padded
            if place == 0:
                starts.append(start)
            prev_end = start + length
            prev_length = length
            write_end[layer] = prev_end + lat + length
        iteration += 1
    lengths = np.diff(starts).tolist()
    return Timing(cycles=int(lengths[-1]), first=int(lengths[0]),
                  stall=int(stall), padding=int(padding), idle=idle,
                  read=int(sum(read_cycles[g] for g, _ in sequence)),
                  lengths=lengths)


# =============================================================================
# Compiler
# =============================================================================

def check_limits(code, ptype, w, c, params):
    """Raise TableError when the code or window exceeds the instance."""
    h = code.h(ptype)
    rows, n = h.shape
    problems = []
    if n > params.N_MAX:
        problems.append(f"N = {n} > {params.N_MAX}")
    if rows > params.M_MAX:
        problems.append(f"M = {rows} > {params.M_MAX}")
    if int(h.sum(axis=1).max(initial=0)) > params.ROW_COLS_MAX:
        problems.append(f"row weight > {params.ROW_COLS_MAX}")
    if not params.W_MIN <= w <= params.W_MAX:
        problems.append(f"W = {w} outside {params.W_MIN}..{params.W_MAX}")
    if not 1 <= c <= w - 1:
        problems.append(f"C = {c} outside 1..W-1")
    if problems:
        raise TableError(", ".join(problems))


def build_table(code, ptype, h, masks, groups, w, c, params, order, time_limit) -> Table:
    """Order the columns of every group and build the table on those groups."""
    slots, columns, slot_cycles = [], [], []
    for group in groups:
        data_slots = max(1, -(-int(h[group].sum(axis=1).max()) // 2))
        group_columns, cycles = order_columns(h, group, data_slots, params,
                                              order, time_limit)
        slots.append(data_slots + 1)
        columns.append(group_columns)
        slot_cycles.append(cycles)
    words = w * sum(slots)
    if words > params.MSG_WORDS_MAX:
        raise TableError(f"message memory {words} > {params.MSG_WORDS_MAX}")

    check_group = np.full(h.shape[0], -1, dtype=np.int64)
    check_pos = np.full(h.shape[0], -1, dtype=np.int64)
    for g, group in enumerate(groups):
        for k, check in enumerate(group):
            check_group[check] = g
            check_pos[check] = k

    layers, distance = layer_sequence(len(groups), w)
    table = Table(ptype=ptype, code_name=code.name, n=code.n, m=h.shape[0],
                  k=masks.shape[0], w=w, c=c, h=h, masks=masks, groups=groups,
                  slots=slots, columns=columns, slot_cycles=slot_cycles,
                  layers=layers, check_group=check_group, check_pos=check_pos,
                  min_distance=distance, timing=None, params=params,
                  order=order)
    table.timing = table.timing_for()
    return table


def compile_table(code, ptype, w=12, c=6, params=Params(), order="balanced",
                  time_limit=10.0) -> Table:
    """Compile the tables of type ptype for a window of w rounds."""
    ptype = codes_module.type_index(ptype)
    check_limits(code, ptype, w, c, params)
    h = code.h(ptype)
    masks = code.masks(ptype)
    if masks.shape[0] > params.K_MAX:
        raise TableError(f"K = {masks.shape[0]} > {params.K_MAX}")

    groups = group_rows(h, params.NCP, time_limit)
    if len(groups) > params.G_MAX:
        raise TableError(f"G = {len(groups)} > {params.G_MAX}")

    return build_table(code, ptype, h, masks, groups, w, c, params, order, time_limit)


def compile_pair(code, w=12, c=6, params=Params(), order="balanced"):
    """Compile the X and Z tables of one code."""
    return (compile_table(code, 0, w, c, params, order),
            compile_table(code, 1, w, c, params, order))


def compile_grouped(code, ptype, groups, w=12, c=6, params=Params(), order="natural",
                    time_limit=10.0) -> Table:
    """Compile the tables of type ptype on groups given by the caller.

    ``groups[g]`` lists the physical checks of group g in position order, so
    a test can place checks at chosen positions, and so in chosen
    measurement banks, instead of the groups the search finds. Every check
    must appear exactly once and the rows of a group must have disjoint
    columns. The column order, layer sequence and timing are built as in
    ``compile_table``.
    """
    ptype = codes_module.type_index(ptype)
    check_limits(code, ptype, w, c, params)
    h = code.h(ptype)
    masks = code.masks(ptype)
    if masks.shape[0] > params.K_MAX:
        raise TableError(f"K = {masks.shape[0]} > {params.K_MAX}")
    groups = [[int(j) for j in group] for group in groups]
    if len(groups) > params.G_MAX:
        raise TableError(f"G = {len(groups)} > {params.G_MAX}")
    if sorted(j for group in groups for j in group) != list(range(h.shape[0])):
        raise TableError("the groups do not hold every check exactly once")
    for g, group in enumerate(groups):
        if not 1 <= len(group) <= params.NCP:
            raise TableError(f"group {g} holds {len(group)} rows")
        if int(h[group].sum(axis=0).max()) > 1:
            raise TableError(f"group {g} has two rows on one column")

    return build_table(code, ptype, h, masks, groups, w, c, params, order, time_limit)
