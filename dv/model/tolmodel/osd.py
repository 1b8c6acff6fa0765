# =============================================================================
# osd.py : post-processing on small clusters of unsatisfied checks
# =============================================================================
"""Post-processing (OSD-0) of a window that BP left unconverged.

A variable is named ``(kind, round, index)``: ``(DATA, t, q)`` for e(q,t)
and ``(MEAS, t, j)`` for f(j,t). A check is ``(j, t)``. ``rows`` maps a
physical check j to the data columns of row j (the row table), and
``columns`` maps a data column q to its checks in column-table order.

``osd_core`` is the part that ``tol_osd`` computes after the sweep. It
takes the seeds, the reliabilities and the two tables and returns an
``OsdResult``, so a unit testbench can drive it without a window.
``post_process`` runs the whole step on a decoded window: the sweep, the
reliabilities of the readout and the core, and toggles the best state of
the flipped variables.

Elimination works on Python integers as bit rows, bit c for the cluster
variable at sorted position c and bit OSD_VARS for the right-hand side.
The list sizes OSD_VARS and OSD_CHECKS are arguments of ``osd_core``, so a
reduced ``tol_osd`` can be compared at its own sizes.
"""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from . import decoder

# =============================================================================
# Constants
# =============================================================================

OSD_VARS = 64
OSD_CHECKS = 128
COL_CHECKS_MAX = 8
OSD_COST = decoder.OSD_COST

FAIL_NONE, FAIL_VARS, FAIL_CHECKS, FAIL_INCONSISTENT = range(4)
DATA, MEAS = 0, 1

RHS_BIT = OSD_VARS


@dataclass
class OsdResult:
    """Outcome of post-processing for one type of one window.

    ``ran`` is False when OSD was not due or did not fit, and every flag
    then reads 0. ``checks`` lists the cluster checks in row order,
    ``variables`` the cluster variables in sorted order, ``pivots`` the
    pivot row of every sorted column (None when skipped), and ``flips``
    the variables whose best bit is toggled, in sorted order.
    """

    ran: bool = False
    satisfied: bool = False
    corrected: bool = False
    failed: bool = False
    reason: int = FAIL_NONE
    seeds: list = field(default_factory=list)
    variables: list = field(default_factory=list)
    reliability: list = field(default_factory=list)
    checks: list = field(default_factory=list)
    matrix: list = field(default_factory=list)
    pivots: list = field(default_factory=list)
    flips: list = field(default_factory=list)
    decisions: dict = field(default_factory=dict)

    @property
    def fields(self):
        """(satisfied, corrected, failed, reason) as the record gives them."""
        return (int(self.satisfied), int(self.corrected), int(self.failed),
                self.reason)


# =============================================================================
# Graph relations
# =============================================================================

def check_variables(check, rows):
    """Variables of check (j, t): data columns of row j, f(j,t-1), f(j,t)."""
    j, t = check
    out = [(DATA, t, q) for q in rows[j]]
    if t > 0:
        out.append((MEAS, t - 1, j))
    out.append((MEAS, t, j))
    return out


def variable_checks(variable, columns, commit):
    """Checks of rounds below commit that hold a variable, in list order."""
    kind, t, index = variable
    if kind == DATA:
        out = [(j, t) for j in columns[index]]
    else:
        out = [(index, t), (index, t + 1)]
    return [(j, r) for j, r in out if r < commit]


def sort_key(variable, reliability):
    kind, t, index = variable
    return (reliability, kind, t, index)


def columns_of_h(h):
    """Column table lists (checks in ascending j) of a parity-check matrix."""
    h = np.asarray(h)
    return [tuple(int(j) for j in np.flatnonzero(h[:, q]))
            for q in range(h.shape[1])]


def rows_of_h(h):
    h = np.asarray(h)
    return [tuple(int(q) for q in np.flatnonzero(h[j]))
            for j in range(h.shape[0])]


def rows_of_engine(engine):
    """Row lists of an EngineTable, data columns in compiled order."""
    rows = [()] * engine.m
    for group in engine.groups:
        for _, check, used in group:
            if check < engine.m:
                rows[check] = tuple(q for q in used if q < engine.n)
    return rows


# =============================================================================
# Elimination
# =============================================================================

def eliminate(matrix, width):
    """Gauss-Jordan over GF(2) in column order, first free row as pivot.

    ``matrix`` holds one int per row with the right-hand side in a bit
    above the first ``width`` (RHS_BIT at the package sizes).
    Returns the reduced rows and the pivot row of every column (None when
    no row is left with a 1 there).
    """
    rows = list(matrix)
    used = [False] * len(rows)
    pivots = []
    for column in range(width):
        bit = 1 << column
        pivot = next((r for r, row in enumerate(rows)
                      if row & bit and not used[r]), None)
        pivots.append(pivot)
        if pivot is None:
            continue
        used[pivot] = True
        for r, row in enumerate(rows):
            if r != pivot and row & bit:
                rows[r] = row ^ rows[pivot]
    return rows, pivots


# =============================================================================
# Core
# =============================================================================

def osd_core(seeds, reliability, rows, columns, commit, decisions=None,
             osd_vars=OSD_VARS, osd_checks=OSD_CHECKS):
    """Cluster, order, matrix, elimination and result of one window.

    ``seeds`` are the unsatisfied checks (j, t), t < commit, in sweep
    order. ``reliability`` maps a variable to its magnitude (a dict or a
    callable). ``decisions`` optionally maps a variable to its best bit,
    and the result then holds the best bit of every cluster variable after
    OSD. An empty seed list gives a satisfied result. ``osd_vars`` and
    ``osd_checks`` are the list sizes, and the right-hand side of a matrix
    row is at bit ``osd_vars``.
    """
    lookup = reliability if callable(reliability) else reliability.__getitem__
    out = OsdResult(ran=True, seeds=[tuple(s) for s in seeds])
    if not out.seeds:
        out.satisfied = True
        return out
    if len(out.seeds) > osd_checks:
        out.failed, out.reason = True, FAIL_CHECKS
        return out

    # cluster variables
    found = []
    seen = set()
    for check in out.seeds:
        for variable in check_variables(check, rows):
            if variable not in seen:
                seen.add(variable)
                found.append(variable)
    if len(found) > osd_vars:
        out.failed, out.reason = True, FAIL_VARS
        return out

    # order
    magnitude = {v: lookup(v) for v in found}
    out.variables = sorted(found, key=lambda v: sort_key(v, magnitude[v]))
    out.reliability = [magnitude[v] for v in out.variables]

    # cluster checks
    listed = list(out.seeds)
    known = set(listed)
    for variable in out.variables:
        for check in variable_checks(variable, columns, commit):
            if check not in known:
                known.add(check)
                listed.append(check)
    out.checks = listed
    if len(listed) > osd_checks:
        out.failed, out.reason = True, FAIL_CHECKS
        return out

    # matrix
    rhs_bit = osd_vars
    column_of = {v: c for c, v in enumerate(out.variables)}
    seed_set = set(out.seeds)
    matrix = []
    for check in listed:
        row = 0
        for variable in check_variables(check, rows):
            if variable in column_of:
                row |= 1 << column_of[variable]
        if check in seed_set:
            row |= 1 << rhs_bit
        matrix.append(row)
    out.matrix = matrix

    # elimination and result
    reduced, out.pivots = eliminate(matrix, len(out.variables))
    pivot_rows = {p for p in out.pivots if p is not None}
    consistent = all(not (row >> rhs_bit) & 1
                     for r, row in enumerate(reduced) if r not in pivot_rows)
    if not consistent:
        out.failed, out.reason = True, FAIL_INCONSISTENT
    else:
        out.corrected = True
        out.flips = [out.variables[c] for c, p in enumerate(out.pivots)
                     if p is not None and (reduced[p] >> rhs_bit) & 1]
    if decisions is not None:
        get = decisions if callable(decisions) else decisions.__getitem__
        flipped = set(out.flips)
        out.decisions = {v: int(get(v)) ^ int(v in flipped)
                         for v in out.variables}
    return out


# =============================================================================
# Window step
# =============================================================================

def flat_index(variable, n, m, length):
    kind, t, index = variable
    if kind == DATA:
        return t * n + index
    return n * length + t * m + index


def sweep(graph, state, detectors, commit):
    """Seeds and every unsatisfied check of the sweep, in sweep order.

    The sweep walks the layer sequence (layers of rounds below L) and the
    positions of each group, and tests every check against ``state``, the
    readout sign of every variable.
    """
    n, m, length = graph.n, graph.m, graph.length
    state = np.asarray(state, dtype=bool)
    detectors = np.asarray(detectors, dtype=bool)
    rows = rows_of_engine(graph.table)
    unsatisfied = []
    for g, t in graph.layer_keys:
        for _, check, _ in graph.table.groups[g]:
            if check >= m:
                continue
            names = [flat_index(v, n, m, length)
                     for v in check_variables((check, t), rows)]
            parity = bool(np.bitwise_xor.reduce(state[names]))
            if parity ^ bool(detectors[t * m + check]):
                unsatisfied.append((check, t))
    seeds = [c for c in unsatisfied if c[1] < commit]
    return seeds, unsatisfied


def readout_reliability(result):
    """Reliability of every variable as the readout supplies its sign.

    The sign comes from a posterior copy or the prior when the best state
    is the one left by the window's last iteration (``result.source``), and
    its magnitude is then the reliability. Otherwise it comes from an older
    best bit, and the reliability is the magnitude of the newest posterior
    when its sign agrees with that bit and 0 when it does not.
    """
    if result.source is not None:
        return np.abs(result.source)
    newest = np.asarray(result.newest)
    agree = (newest < 0) == np.asarray(result.state, dtype=bool)
    return np.where(agree, np.abs(newest), 0)


def post_process(graph, result, detectors, commit, columns, fits=True):
    """OSD of one decoded window; toggles ``result.state`` where it flips.

    Runs only for an unconverged result. When ``fits`` is False OSD was due
    but L_osd did not fit, so the result is flagged budget-limited instead.
    Sets and returns ``result.osd``.
    """
    if result.converged:
        result.osd = OsdResult()
        return result.osd
    if not fits:
        result.budget_limited = True
        result.osd = OsdResult()
        return result.osd
    n, m, length = graph.n, graph.m, graph.length
    rows = rows_of_engine(graph.table)
    seeds, _ = sweep(graph, result.state, detectors, commit)
    magnitude = readout_reliability(result)
    state = np.asarray(result.state, dtype=bool).copy()

    def reliability(variable):
        value = magnitude[flat_index(variable, n, m, length)]
        return int(value) if np.issubdtype(magnitude.dtype, np.integer) \
            else float(value)

    out = osd_core(seeds, reliability, rows, columns, commit)
    for variable in out.flips:
        index = flat_index(variable, n, m, length)
        state[index] = not state[index]
    result.state = state
    result.osd = out
    return out
