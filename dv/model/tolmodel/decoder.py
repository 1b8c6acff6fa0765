# =============================================================================
# decoder.py : bit-exact window decoder of one belief-propagation engine
# =============================================================================
"""Window decoder of one Pauli type, integer arithmetic of the specification.

The schedule code (layers, runs, restarts, best state) is shared with the
float64 twin in ``floatmodel``, which only swaps the arithmetic object.

Variables of a window of L rounds are numbered as in the specification:
``t N + q`` for the data variable e(q, t) and ``N L + t M + j`` for the
measurement variable f(j, t). Priors and detectors are passed flat in that
order (detectors as ``t M + j``).

``budget`` stands in for the cycle budget, which a transaction-level model
cannot evaluate. It is None (the budget never binds), an int (the total
number of iterations the budget lets the window run) or a callable
``budget(done, restart) -> bool`` asked before every iteration and before
every restart, with ``done`` the iterations run so far in the window and
``restart`` True for a restart. The first iteration of a restarted run is
asked like any other, because section 6.6 refuses it when the right side of
the rule has fallen during the restart's drain. The restart then counts and
the window commits the best state of its earlier runs. The int form cannot
express a restart refused while a plain iteration still fits, which the
restart rule (``restart_room``) makes common, nor a restart made whose first
iteration is refused.

``source`` and ``newest`` of the result give what post-processing needs
from the readout: the values that hold the committed state when the readout
takes its sign from a posterior copy or the prior, None when it takes the
best-decision bit of an older state, and the newest posterior of every
variable with the epoch rule applied (the prior of the last run where no
iteration of that run wrote the variable).
"""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from .fixed import LLR_MAX, SP_FRAC, SP_RES, lse_table, sat8, sat10

COLUMN_NONE = 0x7FF
CHECK_NONE = 0x3FF
RANK_MAX = 255


# =============================================================================
# Tables and configuration
# =============================================================================

@dataclass
class EngineTable:
    """Decoded tables of one engine as the decoder reads them.

    ``groups[g]`` lists the used positions of group g as (position, check,
    columns) in position order, columns being the data columns of the data
    slots in compiled order, unused lanes removed. ``layers`` lists
    (group, round) in sequence order.
    """

    n: int
    m: int
    groups: list
    layers: list
    problems: list = field(default_factory=list)


@dataclass
class DecodeConfig:
    sum_product: bool = False
    flooding: bool = False
    alpha: int = 12
    beta: int = 0
    cap: int = 24
    restarts: int = 0
    osc: int = 0
    osd: bool = False


@dataclass
class DecodeResult:
    state: np.ndarray
    iterations: int = 0
    restarts: int = 0
    converged: bool = False
    budget_limited: bool = False
    best_count: int | None = None
    counts: list = field(default_factory=list)
    runs: list = field(default_factory=list)
    decimated: list = field(default_factory=list)
    newest: np.ndarray | None = None
    source: np.ndarray | None = None
    osd: object = None


def engine_table_from_compiled(table):
    """EngineTable of a compiler Table, for unit tests of the decoder."""
    groups = []
    for g, checks in enumerate(table.groups):
        data_lanes = 2 * (table.slots[g] - 1)
        rows = []
        for k, check in enumerate(checks):
            columns = [c for c in list(table.columns[g][k])[:data_lanes]
                       if c != COLUMN_NONE]
            rows.append((k, int(check), tuple(int(c) for c in columns)))
        groups.append(rows)
    return EngineTable(n=table.n, m=table.m, groups=groups,
                       layers=[(int(g), int(t)) for g, t in table.layers])


# =============================================================================
# Check updates
# =============================================================================

_SP_TAB = lse_table(SP_FRAC, SP_RES)
_SP_FULL = np.concatenate([_SP_TAB, np.zeros(1, dtype=np.int64)])


def _lse_sp(a, b):
    index = np.minimum(np.abs(a - b) >> (SP_FRAC - SP_RES), len(_SP_TAB))
    return np.maximum(a, b) + _SP_FULL[index]


def box_plus_int(a, b):
    return _lse_sp(np.zeros_like(a), a + b) - _lse_sp(a, b)


def _other_min(magnitude):
    """Per lane, the smallest magnitude over the other lanes of its row."""
    ordered = np.sort(magnitude, axis=1)
    low = ordered[:, :1]
    return np.where(magnitude == low, ordered[:, 1:2], low)


def min_sum_int(q, d, alpha):
    """Normalized min-sum messages of rows q (rows x degree), detectors d."""
    q = np.asarray(q, dtype=np.int64)
    if q.shape[1] < 2:
        return np.zeros_like(q)
    negative = q < 0
    magnitude = (alpha * _other_min(np.abs(q))) >> 4
    parity = (negative.sum(axis=1) & 1).astype(bool) ^ np.asarray(d, bool)
    flip = parity[:, None] ^ negative
    return np.where(flip, -magnitude, magnitude)


def _extrinsic(values, plus):
    degree = values.shape[1]
    forward = [values[:, 0]]
    for i in range(1, degree - 1):
        forward.append(plus(forward[-1], values[:, i]))
    backward = [None] * degree
    backward[degree - 1] = values[:, degree - 1]
    for i in range(degree - 2, 0, -1):
        backward[i] = plus(values[:, i], backward[i + 1])
    out = [backward[1]]
    for i in range(1, degree - 1):
        out.append(plus(forward[i - 1], backward[i + 1]))
    out.append(forward[degree - 2])
    return np.stack(out, axis=1)


def sum_product_int(q, d):
    """Sum-product messages with the F = 4, R = 4 lse box-plus."""
    q = np.asarray(q, dtype=np.int64)
    if q.shape[1] < 2:
        return np.zeros_like(q)
    value = _extrinsic(4 * q, box_plus_int)
    value = np.where(np.asarray(d, bool)[:, None], -value, value)
    return sat8((value + 2) >> 2)


def damp_int(old, new, beta):
    return sat8(old + (((8 - beta) * (new - old)) >> 3))


class IntegerArithmetic:
    """Arithmetic of the specification: s10 posteriors, s8 messages."""

    dtype = np.int64
    fixed = LLR_MAX
    kernel_mode = 0

    def __init__(self, config):
        self.config = config

    def split(self, posterior, message):
        extrinsic = sat10(posterior - message)
        return extrinsic, sat8(extrinsic)

    def check(self, q, d):
        if self.config.sum_product:
            return sum_product_int(q, d)
        return min_sum_int(q, d, self.config.alpha)

    def damp(self, old, new):
        return damp_int(old, new, self.config.beta)

    def write(self, extrinsic, message):
        return sat10(extrinsic + message)

    def accumulate(self, total, message):
        return sat10(total + message)

    def rank(self, magnitude):
        return np.minimum(magnitude, RANK_MAX)


# =============================================================================
# Window graph
# =============================================================================

@dataclass
class Block:
    """Rows of one layer with one degree, processed together."""

    variables: np.ndarray
    detector_index: np.ndarray
    layer: int
    rows: np.ndarray


class WindowGraph:
    """Spacetime graph of one engine for windows of length L."""

    def __init__(self, table, length):
        self.table = table
        self.length = length
        n, m = table.n, table.m
        self.n, self.m = n, m
        self.size = n * length + m * length
        self.problems = list(table.problems)
        self.layer_keys = []
        self.blocks = []
        self.edges = {}
        sequence = table.layers or []
        for place, (g, t) in enumerate(sequence):
            if t >= length:
                continue
            if g >= len(table.groups):
                self.problems.append(f"layer {place} names group {g}")
                continue
            self.layer_keys.append((g, t))
            self.blocks.append(self._layer_blocks(g, t, len(self.blocks)))

    def flat(self):
        """Rows in processing order as arrays for the compiled kernel.

        Returns (edge start per row and one past the last, edge variables,
        detector index per row, message offset per row). Blocks with the
        same layer and rows share their messages, as in ``_Run``.
        """
        if getattr(self, "_flat", None) is None:
            starts, variables, detectors, offsets = [0], [], [], []
            bases = {}
            size = 0
            for layer_blocks in self.blocks:
                for block in layer_blocks:
                    key = (self.layer_keys[block.layer], tuple(block.rows))
                    degree = block.variables.shape[1]
                    if key not in bases:
                        bases[key] = size
                        size += block.variables.size
                    for i, row in enumerate(block.variables):
                        variables.extend(int(v) for v in row)
                        starts.append(len(variables))
                        detectors.append(int(block.detector_index[i]))
                        offsets.append(bases[key] + i * degree)
            self._flat = (np.array(starts, dtype=np.int64),
                          np.array(variables, dtype=np.int64),
                          np.array(detectors, dtype=np.int64),
                          np.array(offsets, dtype=np.int64), size)
        return self._flat

    def _row_edges(self, check, columns, t):
        n, m, length = self.n, self.m, self.length
        edges = []
        for q in columns:
            if q >= n:
                self.problems.append(f"column {q} at or beyond N")
                continue
            edges.append(t * n + q)
        if t >= 1:
            edges.append(n * length + (t - 1) * m + check)
        edges.append(n * length + t * m + check)
        return edges

    def _layer_blocks(self, g, t, layer):
        rows = []
        for position, check, columns in self.table.groups[g]:
            if check >= self.m:
                self.problems.append(f"group {g} position {position} "
                                     f"names check {check}")
                continue
            rows.append((position, check, self._row_edges(check, columns, t)))
        seen = [v for _, _, edges in rows for v in edges]
        disjoint = len(seen) == len(set(seen))
        if not disjoint:
            self.problems.append(f"layer ({g}, {t}) rows share variables")
        blocks = []
        if disjoint:
            by_degree = {}
            for row in rows:
                by_degree.setdefault(len(row[2]), []).append(row)
            parts = [by_degree[key] for key in sorted(by_degree)]
        else:
            parts = [[row] for row in rows]
        for part in parts:
            blocks.append(Block(
                variables=np.array([edges for _, _, edges in part],
                                   dtype=np.int64),
                detector_index=np.array([t * self.m + check
                                         for _, check, _ in part],
                                        dtype=np.int64),
                layer=layer,
                rows=np.array([position for position, _, _ in part])))
        return blocks


# =============================================================================
# Decoder
# =============================================================================

# restart settle of section 6.6: last write to the next run's first begin
RESTART_SETTLE = 26


# fixed parts of the post-processing length L_osd of section 6.7: the
# settle S around the sweep and tol_osd, and the cost C_osd after the sweep,
# 5 OSD_VARS + OSD_CHECKS + 46 at 64 variables and 128 checks
OSD_SETTLE = 13
OSD_COST = 5 * 64 + 128 + 46


def osd_length(iteration, write=None):
    """L_osd = I + P + OSD_SETTLE + OSD_COST, P being I + 44 before one is
    measured."""
    if write is None:
        write = iteration + 44
    return iteration + write + OSD_SETTLE + OSD_COST


def iteration_room(iteration, write=None, osd=False):
    """Cycles an iteration needs before the limit of section 6.6, I + P, so
    that its last write lands by the limit. With OSD enabled it also keeps
    L_osd free behind it. ``write`` is the measured write phase P, I + 44
    before one is measured."""
    room = osd_length(iteration, write) if osd else 0
    if write is None:
        write = iteration + 44
    return iteration + write + room


def restart_room(iteration, write=None, osd=False):
    """Cycles a restart needs before the limit of section 6.6: its drain,
    I + P + SETTLE, and the first iteration of the new run with its write
    phase, plus L_osd with OSD enabled. ``write`` is the measured write
    phase P, from the cycle in which an iteration's last slot is accepted to
    its last write, I + 44 before one is measured."""
    room = osd_length(iteration, write) if osd else 0
    if write is None:
        write = iteration + 44
    return 2 * iteration + 2 * write + RESTART_SETTLE + room


def window_tail(tail, n, commit, c):
    """Tail of section 6.6 of a window that commits ``commit`` rounds under
    W and C: TAIL, plus the readout of 2 ceil(N/64) words per round beyond
    C for a final window, at most 0xFFFF."""
    extra = 2 * -(-n // 64) * max(commit - c, 0)
    return min(tail + extra, 0xFFFF)


def osd_fits(now, limit, iteration, write=None):
    """Start test of post-processing decided at cycle ``now``."""
    return now + osd_length(iteration, write) <= limit


def _budget_function(budget):
    if budget is None:
        return lambda done, restart: True
    if callable(budget):
        return budget
    limit = int(budget)
    return lambda done, restart: done < limit


class _Run:
    """Posteriors and messages of one run."""

    def __init__(self, graph, prior, arithmetic):
        self.posterior = prior.copy()
        self.messages = {}
        self.flat = None
        if _use_kernel(arithmetic):
            size = graph.flat()[4]
            self.flat = np.zeros(size, dtype=arithmetic.dtype)
            return
        for layer_blocks in graph.blocks:
            for block in layer_blocks:
                key = (graph.layer_keys[block.layer], tuple(block.rows))
                if key not in self.messages:
                    self.messages[key] = np.zeros(block.variables.shape,
                                                  dtype=arithmetic.dtype)


# =============================================================================
# Compiled kernel
# =============================================================================

# Min-sum iterations run in a numba kernel when numba is present. It walks
# the rows one at a time in processing order, which gives the same values as
# the block code because the rows of one block never share a variable.
USE_KERNEL = True
_KERNEL = None
_FINITE = 1.0e12


def _build_kernel(integer):
    import numba

    jit = numba.njit(cache=False)
    if integer:
        @jit
        def extrinsic_of(value):
            return min(max(value, -511), 511)

        @jit
        def message_of(value):
            return min(max(value, -127), 127)

        @jit
        def scale(alpha, other):
            return (alpha * other) >> 4

        @jit
        def damp(old, new, beta):
            return min(max(old + (((8 - beta) * (new - old)) >> 3), -127),
                       127)

        @jit
        def rank_of(value):
            return min(abs(value), 255)
    else:
        @jit
        def extrinsic_of(value):
            return min(max(value, -_FINITE), _FINITE)

        @jit
        def message_of(value):
            return value

        @jit
        def scale(alpha, other):
            return alpha / 16.0 * other

        @jit
        def damp(old, new, beta):
            return old + (8 - beta) / 8.0 * (new - old)

        @jit
        def rank_of(value):
            return abs(value)

    @jit
    def run_iteration(flooding, alpha, beta, starts, variables, detector_rows,
                      offsets, posterior, messages, detectors, prior,
                      scratch_q, scratch_new):
        count = 0
        changed = False
        best_rank = rank_of(prior[0])
        best_var = -1
        total = prior.copy()
        source = posterior.copy() if flooding else posterior
        rows = len(starts) - 1
        for r in range(rows):
            e0 = starts[r]
            degree = starts[r + 1] - e0
            base = offsets[r]
            d = detectors[detector_rows[r]]

            # split, parity and the two smallest magnitudes
            parity = d
            negatives = d
            low1 = abs(message_of(extrinsic_of(source[variables[e0]]
                                               - messages[base])))
            low2 = low1
            for i in range(degree):
                value = source[variables[e0 + i]]
                q = message_of(extrinsic_of(value - messages[base + i]))
                scratch_q[i] = q
                if value < 0:
                    parity = not parity
                if q < 0:
                    negatives = not negatives
                magnitude = abs(q)
                if i == 0:
                    low1 = magnitude
                elif i == 1:
                    if magnitude < low1:
                        low2 = low1
                        low1 = magnitude
                    else:
                        low2 = magnitude
                elif magnitude < low1:
                    low2 = low1
                    low1 = magnitude
                elif magnitude < low2:
                    low2 = magnitude

            # new messages
            for i in range(degree):
                if degree < 2:
                    scratch_new[i] = 0
                    continue
                other = low2 if abs(scratch_q[i]) == low1 else low1
                magnitude = scale(alpha, other)
                if negatives != (scratch_q[i] < 0):
                    scratch_new[i] = -magnitude
                else:
                    scratch_new[i] = magnitude

            # candidate of an unsatisfied row
            if parity:
                count += 1
                for i in range(degree):
                    variable = variables[e0 + i]
                    rank = rank_of(source[variable])
                    if best_var < 0 or rank < best_rank or \
                            (rank == best_rank and variable < best_var):
                        best_rank = rank
                        best_var = variable

            # damping and writes
            for i in range(degree):
                variable = variables[e0 + i]
                old = messages[base + i]
                damped = damp(old, scratch_new[i], beta)
                messages[base + i] = damped
                if flooding:
                    total[variable] = extrinsic_of(total[variable] + damped)
                else:
                    value = source[variable]
                    written = extrinsic_of(extrinsic_of(value - old) + damped)
                    if (written < 0) != (value < 0):
                        changed = True
                    posterior[variable] = written
        if flooding:
            posterior[:] = total
        return count, changed, best_var

    return run_iteration


def _use_kernel(arithmetic):
    global _KERNEL, USE_KERNEL
    mode = getattr(arithmetic, "kernel_mode", None)
    if not USE_KERNEL or mode is None or arithmetic.config.sum_product:
        return False
    if _KERNEL is None:
        try:
            _KERNEL = (_build_kernel(True), _build_kernel(False))
        except ImportError:
            USE_KERNEL = False
            return False
    return True


def _iteration_kernel(graph, run, detectors, arithmetic, flooding, prior):
    starts, variables, detector_rows, offsets, _ = graph.flat()
    before = run.posterior < 0
    width = int(np.diff(starts).max(initial=1))
    scratch_q = np.zeros(width, dtype=arithmetic.dtype)
    scratch_new = np.zeros(width, dtype=arithmetic.dtype)
    count, changed, best_var = _KERNEL[arithmetic.kernel_mode](
        flooding, arithmetic.config.alpha,
        arithmetic.config.beta, starts, variables, detector_rows, offsets,
        run.posterior, run.flat, detectors,
        np.asarray(prior, dtype=arithmetic.dtype), scratch_q, scratch_new)
    return int(count), bool(changed), \
        None if best_var < 0 else int(best_var), before


# =============================================================================
# Decoder
# =============================================================================

def _iteration(graph, run, detectors, arithmetic, flooding, prior):
    """One iteration; returns (count, changed, candidate, state_before)."""
    if run.flat is not None:
        return _iteration_kernel(graph, run, detectors, arithmetic, flooding,
                                 prior)
    count = 0
    changed = False
    best_abs = None
    best_var = None
    before = run.posterior < 0
    if flooding:
        total = prior.copy()
        source = run.posterior
    for layer_blocks in graph.blocks:
        for block in layer_blocks:
            key = (graph.layer_keys[block.layer], tuple(block.rows))
            message = run.messages[key]
            variables = block.variables
            posterior = source[variables] if flooding \
                else run.posterior[variables]
            extrinsic, q = arithmetic.split(posterior, message)
            hard = posterior < 0
            d = detectors[block.detector_index]
            unsatisfied = d ^ (hard.sum(axis=1) & 1).astype(bool)
            updated = arithmetic.damp(message, arithmetic.check(q, d))
            run.messages[key] = updated
            if flooding:
                total[variables] = arithmetic.accumulate(total[variables],
                                                         updated)
            else:
                written = arithmetic.write(extrinsic, updated)
                changed |= bool(np.any((written < 0) != hard))
                run.posterior[variables] = written
            if np.any(unsatisfied):
                count += int(unsatisfied.sum())
                magnitude = arithmetic.rank(np.abs(posterior[unsatisfied]))
                names = variables[unsatisfied]
                low = magnitude.min()
                name = int(names[magnitude == low].min())
                if best_abs is None or low < best_abs \
                        or (low == best_abs and name < best_var):
                    best_abs, best_var = low, name
    if flooding:
        run.posterior = total
    return count, changed, best_var, before


def decode(graph, prior, detectors, config, arithmetic=None, budget=None):
    """Decode one window; prior and detectors are flat arrays.

    Returns a DecodeResult whose ``state`` is the committed hard-decision
    vector over every variable.
    """
    arithmetic = arithmetic or IntegerArithmetic(config)
    prior = np.asarray(prior, dtype=arithmetic.dtype)
    detectors = np.asarray(detectors, dtype=bool)
    allowed = _budget_function(budget)
    flooding = bool(config.flooding)
    result = DecodeResult(state=prior < 0)
    best = None
    best_values = None
    best_event = None
    events = 0
    fixed = {}

    def restart_allowed(candidate):
        if result.restarts >= config.restarts or candidate is None:
            return False
        if allowed(result.iterations, True):
            return True
        result.budget_limited = True
        return False

    while True:
        run_prior = prior.copy()
        for variable, value in fixed.items():
            run_prior[variable] = value
        run = _Run(graph, run_prior, arithmetic)
        run_iterations = 0
        run_low = None
        stale = 0
        watch = bool(config.osc)
        candidate = None
        counts = []
        ended = "cap"
        restart = False

        while run_iterations < config.cap:
            if not allowed(result.iterations, False):
                result.budget_limited = True
                ended = "budget"
                break
            values_before = run.posterior.copy() if flooding else None
            count, changed, candidate, before = _iteration(
                graph, run, detectors, arithmetic, flooding, run_prior)
            events += 1
            result.iterations += 1
            run_iterations += 1
            counts.append(count)

            if flooding:
                state, credited = before, count
                converged = count == 0
            else:
                state = run.posterior < 0
                converged = count == 0 and not changed
                credited = None if (count == 0 and changed) else count
            if credited is not None and (best is None or credited < best[0]):
                best = (credited, state.copy())
                best_values = values_before if flooding \
                    else run.posterior.copy()
                best_event = events
            if converged:
                result.converged = True
                ended = "converged"
                break

            if run_low is None or count < run_low:
                run_low, stale = count, 0
            else:
                stale += 1
            if watch and stale >= config.osc:
                if restart_allowed(candidate):
                    ended, restart = "oscillation", True
                    break
                # no restart possible, the run goes on to the cap
                watch = False

        if ended == "cap":
            restart = restart_allowed(candidate)
        result.runs.append({"iterations": run_iterations, "end": ended,
                            "counts": counts, "candidate": candidate})
        result.counts.extend(counts)
        if not restart:
            break
        value = arithmetic.fixed if run.posterior[candidate] < 0 \
            else -arithmetic.fixed
        fixed[candidate] = value
        result.decimated.append((candidate, value))
        result.restarts += 1
        events += 1

    # readout source of the committed state
    result.newest = run.posterior.copy()
    if best is not None:
        result.best_count = best[0]
        result.state = best[1]
        result.source = best_values if best_event == events else None
    else:
        result.source = prior.copy()
    return result
