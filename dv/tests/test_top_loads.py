# =============================================================================
# test_top_loads.py : tol_top with load beats that conflict on one bank
# =============================================================================
"""Top-level tests of window starts behind slow load beats.

A measurement load beat carries 64 consecutive checks, and check j of round
t is written to bank 2k + (t mod 2), k being its position in its group.
Checks of one beat that share a position meet on one bank and are written
over several cycles, so the beat can still wait in the engine's port when
the window starts. The codes below raise the largest such count in a beat
from 3 (default table) to 8, 18 and 36. Every record is compared with the
block model beat by beat.
"""

import functools
import os
import sys

import numpy as np
import pytest

import test_top_osd as top_osd
import topenv as te
from topenv import BOUND, CTRL_ENABLE
from tolmodel import bitexact as bx
from tolmodel import codes, compiler, image, stim

BUILD = "top_loads"
NLANE = 64

ALPHA = 12 << 4
LAYERED = ALPHA
FLOODING = ALPHA | te.ALGO_FLOODING
OSD = ALPHA | te.ALGO_OSD

# Input faster than the default bucket refill, one token per 16 cycles, 15 held
RATE_FAST = 16 | (15 << 16)


# =============================================================================
# Codes
# =============================================================================

@functools.lru_cache(maxsize=None)
def paired():
    """Gross code beside 16 pairs of weight-8 columns, compiled as usual."""
    code = top_osd.paired_code()
    return code, compiler.compile_pair(code), 12, 6


@functools.lru_cache(maxsize=None)
def one_bank():
    """bb72 with every check alone in its group, so at position 0.

    All 36 checks of a measurement beat then land on one bank. W = 8 is the
    longest window whose message memory holds 36 groups of 4 slots.
    """
    code = codes.get("bb72")
    groups = [[j] for j in range(code.m(0))]
    tables = tuple(compiler.compile_grouped(code, p, groups, w=8, c=4) for p in (0, 1))
    return code, tables, 8, 4


def checkerboard(size, rows=32):
    """Toric checks of a size x size torus in column-disjoint groups.

    Checks of equal (i + b) parity share no qubit, so each parity class is
    cut into groups of ``rows`` checks.
    """
    classes = [[], []]
    for j in range(size * size):
        classes[(j // size + j % size) % 2].append(j)
    return [part[i:i + rows] for part in classes for i in range(0, len(part), rows)]


@functools.lru_cache(maxsize=None)
def largest():
    """Toric code at N_MAX and M_MAX, checks numbered position first.

    Check (g, k) is renamed k G + g, so the 64 checks of a measurement beat
    hold 18 checks of one position. W = 8 keeps the simulation short.
    """
    size = 24
    base = codes.toric_with_masks(size)
    groups = checkerboard(size)
    perm = np.zeros(base.m(0), dtype=np.int64)
    for g, group in enumerate(groups):
        for k, j in enumerate(group):
            perm[j] = k * len(groups) + g
    code = codes.permute_checks(base, perm_x=perm, perm_z=perm)
    renamed = [[int(perm[j]) for j in group] for group in groups]
    tables = tuple(compiler.compile_grouped(code, p, renamed, w=8, c=4) for p in (0, 1))
    return code, tables, 8, 4


@functools.lru_cache(maxsize=None)
def gross():
    code = codes.get("gross")
    return code, te.tables_of("gross"), 12, 6


CODES = {"paired": paired, "one_bank": one_bank, "largest": largest, "gross": gross}


def load_conflicts(table):
    """Largest number of checks of one measurement beat on one bank."""
    worst = 0
    for base in range(0, table.m, NLANE):
        positions = table.check_pos[base:base + NLANE]
        worst = max(worst, int(np.bincount(positions).max()))
    return worst


def make_image(code_name, extra, columns=True):
    """Image and registers of a code; the column table only when asked.

    The column table is read only with OSD set, and at 1,152 qubits its
    2,304 words per type would double the table load time.
    """
    code, tables, w, c = CODES[code_name]()
    sigmas = [stim.sigma_array(code, p, 0.30, 0.30) for p in (0, 1)]
    writes = image.build_image(tables[0], tables[1], sigmas[0], sigmas[1])
    if not columns:
        writes = [entry for entry in writes
                  if (entry[0] >> image.TAB_SEL_LSB) & 7 != image.TAB_COL]
    crc = image.crc_of(writes)
    registers = image.register_values(tables[0], tables[1], crc=crc) + list(extra)
    return te.Image(code.name, w, c, 0.30, writes, registers, crc)


# =============================================================================
# Cases
# =============================================================================

# code, CFG_ALGO, cap (None keeps 24), CFG_LATENCY.BOUND (None keeps 4,608),
# rounds, round period (0 sends each round right after the one before),
# output backpressure in percent, latency checked against BOUND, and the
# fewest records and queued windows the case must show. Every case takes
# one token per 16 cycles (RATE_FAST), so rounds are never refused.
CASES = {
    "paired_layered": dict(code="paired", algo=LAYERED, cap=4, bound=None, rounds=24,
                           period=0, bp=0, latency=False, records=3, queued=2),
    "paired_flooding_backpressure": dict(code="paired", algo=FLOODING, cap=4, bound=None,
                                         rounds=18, period=0, bp=70, latency=False,
                                         records=2, queued=1),
    "one_bank": dict(code="one_bank", algo=LAYERED, cap=1, bound=12000, rounds=12,
                     period=0, bp=0, latency=False, records=2, queued=1),
    "largest": dict(code="largest", algo=LAYERED, cap=1, bound=12000, rounds=12,
                    period=0, bp=0, latency=False, records=2, queued=1),
    "gross_osd": dict(code="gross", algo=OSD, cap=None, bound=None, rounds=24, period=0,
                      bp=0, latency=True, records=3, queued=2),
}

# Largest position count of a measurement beat that a case must reach
CONFLICTS = {"paired": 8, "one_bank": 36, "largest": 18, "gross": 3}


@functools.lru_cache(maxsize=None)
def plan_cases(case):
    spec = CASES[case]
    extra = []
    if spec["algo"] is not None:
        extra.append((bx.REG_CFG_ALGO, spec["algo"]))
    if spec["cap"] is not None:
        extra.append((bx.REG_CFG_ITER, spec["cap"]))
    if spec["bound"] is not None:
        extra.append((bx.REG_CFG_LATENCY, spec["bound"]))
    osd = spec["algo"] is not None and spec["algo"] & te.ALGO_OSD
    img = make_image(spec["code"], extra, columns=bool(osd) or spec["code"] != "largest")
    code = CODES[spec["code"]]()[0]
    source = stim.generate(code, spec["rounds"], stim.SEEDS["nominal"], sigma_x=0.30,
                           sigma_z=0.30, round_period=spec["period"], start_cycle=te.START)
    script = te.Script().load(img)
    script.reg(bx.REG_CFG_RATE, RATE_FAST)
    script.reg(bx.REG_CTRL, CTRL_ENABLE).go()
    script.finish()
    return [te.Plan(f"loads_{case}", script, source.beats, bp=spec["bp"])]


# =============================================================================
# Fixtures and checks
# =============================================================================

@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected tests."""
    binary = te.build_top_shared(BUILD)
    plans = [plan for group in te.selected_plans(request, sys.modules[__name__])
             for plan in group]
    batch = te.SeededBatch(binary, plans, jobs=int(os.environ.get("TOL_SIM_JOBS", "2")))
    yield batch
    batch.close()


def queued_starts(outcome):
    """Windows whose last round closed before the record ahead of them began.

    Such a window waited for the engines, so it loaded during or right after
    the readout of the window before it and started after its own last load.
    """
    queued = []
    previous = None
    for _, _, record, view, _ in outcome.matched:
        if previous is not None and view.stamp is not None and view.stamp < previous.first:
            queued.append(view.number)
        previous = record
    return queued


@pytest.mark.parametrize("case", list(CASES))
def test_cases(sims, case):
    spec = CASES[case]
    code, tables = CODES[spec["code"]]()[:2]
    conflicts = [load_conflicts(table) for table in tables]
    assert max(conflicts) >= CONFLICTS[spec["code"]], \
        f"{case}: measurement beats put at most {conflicts} checks on one bank"

    (plan,) = plan_cases(case)
    outcome = sims.run(plan, latency_limit=BOUND if spec["latency"] else None)
    latencies = [entry[2] for entry in outcome.latencies]
    te.note(f"{outcome.name}: {conflicts} checks of one beat on one bank (X, Z), "
            f"latency up to {max(latencies, default=None)} cycles")

    if len(outcome.matched) < spec["records"]:
        outcome.fail(f"{outcome.name}: {len(outcome.matched)} records matched, the case "
                     f"needs {spec['records']}")
    if outcome.models and outcome.models[-1].counter_values["OVERFLOW"]:
        outcome.fail(f"{outcome.name}: the model saw ring overflow")
    queued = queued_starts(outcome)
    if len(queued) < spec["queued"]:
        outcome.fail(f"{outcome.name}: windows {queued} waited for the engines, the case "
                     f"needs {spec['queued']}")
    converged = te.converged_windows_reproduce(outcome, code)
    corrected = te.osd_windows_reproduce(outcome, code)
    te.note(f"{outcome.name}: {converged} converged and {corrected} OSD-corrected window "
            f"types checked over GF(2)")
    te.save_summary(outcome, dict(conflicts=conflicts))
    assert not outcome.failures, outcome.report()
