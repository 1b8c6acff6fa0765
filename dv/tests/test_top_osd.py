# =============================================================================
# test_top_osd.py : tol_top with post-processing on small clusters
# =============================================================================
"""Top-level tests of OSD against the bit-exact block model.

Every run is replayed on the model and compared record by record, and every
window type flagged OSD_CORRECTED is checked over GF(2) against its
committed detectors (topenv.osd_windows_reproduce). The cluster-size cases
use zero-iteration windows: CFG_COST.ITER is set so high that no iteration
fits before the limit while L_osd still does, so the sweep sees the prior
decisions and the seeds are exactly the detectors the stimulus sets. Run
the file on one worker, because its simulations start together on first
use.
"""

import functools
import os
import random
import sys

import numpy as np
import pytest

import topenv as te
from topenv import BOUND, CTRL_DRAIN, CTRL_ENABLE, CTRL_FLUSH, CTRL_SWAP
from tolmodel import bitexact as bx
from tolmodel import codes, compiler, osd, stim

BUILD = "top_osd"
F = stim.Fault
DATA, MEAS = osd.DATA, osd.MEAS

ALPHA = 12 << 4
ALGO_OSD = ALPHA | te.ALGO_OSD
ONE = 4096
OSD_IRQ = (1 << bx.FAULT["OSD_CORRECTED"]) | (1 << bx.FAULT["OSD_FAILED"])
OSD_COUNTERS = [bx.REG_COUNTER0 + 4 * bx.FAULT[name] for name in bx.OSD_EVENTS]
REFUSAL_OSD = 4
COLW_LSB = 12

# Zero-iteration budget. With I = 5,000 and P not yet measured (I + 44, no
# iteration runs), L_osd is 10,551 cycles and an iteration needs 15,551.
# BOUND leaves about 13,300 cycles after a window has loaded, so OSD starts
# and no iteration does.
ZERO_ITER = 5000
ZERO_BOUND = 13800
ZERO_BUDGET = 0 | (160 << 16)
ZERO_LATENCY = ZERO_BOUND


def iter_config(cap=24, restarts=0, osc=0):
    return cap | (restarts << 8) | (osc << 16)


def zero_registers(algo=ALGO_OSD):
    return [(bx.REG_CFG_ALGO, algo), (bx.REG_CFG_COST, ZERO_ITER | (256 << 16)),
            (bx.REG_CFG_LATENCY, ZERO_BOUND), (bx.REG_CFG_BUDGET, ZERO_BUDGET)]


# =============================================================================
# Codes
# =============================================================================

def paired_block(pairs):
    """X checks on pairs of equal columns, every column of weight 8.

    Pair p sits in the checks of the circulant graph edges (p, p + d) for
    d = 1 to 4, so every X check holds two pairs (weight 4) and every pair
    eight checks. The Z checks are the pairs themselves, which commute with
    every X check.
    """
    edges = [(p, (p + d) % pairs) for p in range(pairs) for d in range(1, 5)]
    hx = np.zeros((len(edges), 2 * pairs), dtype=np.uint8)
    for row, (a, b) in enumerate(edges):
        hx[row, [2 * a, 2 * a + 1, 2 * b, 2 * b + 1]] = 1
    hz = np.zeros((pairs, 2 * pairs), dtype=np.uint8)
    for p in range(pairs):
        hz[p, [2 * p, 2 * p + 1]] = 1
    return hx, hz


@functools.lru_cache(maxsize=None)
def paired_code():
    """Gross code beside a paired block: X columns of weight 3 and 8."""
    gross = codes.get("gross")
    bx_, bz_ = paired_block(16)
    hx = np.block([[gross.hx, np.zeros((gross.hx.shape[0], bx_.shape[1]), np.uint8)],
                   [np.zeros((bx_.shape[0], gross.n), np.uint8), bx_]])
    hz = np.block([[gross.hz, np.zeros((gross.hz.shape[0], bz_.shape[1]), np.uint8)],
                   [np.zeros((bz_.shape[0], gross.n), np.uint8), bz_]])
    return codes.Code("gross-paired", hx, hz, "weight-8 columns")


@functools.lru_cache(maxsize=None)
def paired_tables():
    return compiler.compile_pair(paired_code())


def code_image(code_name, sigma=0.30, extra=()):
    if code_name == "gross":
        return te.make_image("gross", 12, 6, sigma, list(extra))
    return te.image_of(paired_code(), paired_tables(), 12, 6, sigma, list(extra))


def code_object(code_name):
    return te.code_of("gross") if code_name == "gross" else paired_code()


def code_stream(code_name, rounds, seed, sigma, **options):
    return stim.generate(code_object(code_name), rounds, seed, sigma_x=sigma, sigma_z=sigma,
                         start_cycle=te.START, **options)


def rows_columns(code, ptype):
    h = code.h(ptype)
    return osd.rows_of_h(h), osd.columns_of_h(h)


# =============================================================================
# Injected errors
# =============================================================================

def inject(source, code, ptype, errors, visible=()):
    """Beats of a noise-free stream with errors set through the samples.

    A data error (DATA, r, q) flips the syndrome of the checks of column q
    from stream round r on, and leaves the data sample at 0 unless it is
    named in visible. A measurement error (MEAS, r, j) flips the syndrome of
    check j in round r alone.
    """
    rounds = 1 + max(o["round"] for o in source.origin)
    h = code.h(ptype)
    syndrome = np.zeros((rounds, h.shape[0]), dtype=np.uint8)
    data = {}
    for kind, r, index in errors:
        if kind == DATA:
            syndrome[r:] ^= h[:, index]
            if (kind, r, index) in visible:
                data.setdefault(r, {})[index] = ONE
        else:
            syndrome[r, index] ^= 1
    beats = list(source.beats)
    for r in range(rounds):
        samples = dict(data.get(r, {}))
        samples.update({code.n + int(j): ONE for j in np.flatnonzero(syndrome[r])})
        if samples:
            beats = te.patch_samples(beats, source.origin, ptype, {r}, samples)
    return beats


def odd_checks(code, ptype, errors, first, commit):
    """Committed seeds (j, t) of a window starting at stream round first."""
    h = code.h(ptype)
    odd = {}
    for kind, r, index in errors:
        t = r - first
        checks = [(int(j), t) for j in np.flatnonzero(h[:, index])] if kind == DATA \
            else [(index, t), (index, t + 1)]
        for check in checks:
            odd[check] = odd.get(check, 0) ^ 1
    return [c for c, bit in odd.items() if bit and 0 <= c[1] < commit]


def cluster_size(code, ptype, seeds, commit):
    rows, columns = rows_columns(code, ptype)
    found, checks = set(), set(seeds)
    for check in seeds:
        found.update(osd.check_variables(check, rows))
    for variable in found:
        checks.update(osd.variable_checks(variable, columns, commit))
    return len(found), len(checks)


def errors_of_size(code, ptype, rng, first, variables, checks, commit=6, tries=20000,
                   focus=None):
    """Errors in rounds first + 1 .. first + commit - 3 whose window-local
    seeds give a cluster in the (smallest, largest) ranges of variables and
    checks. focus is a (first column, first check) pair, and errors are then
    taken from the columns and checks from there on."""
    h = code.h(ptype)
    columns = range(focus[0] if focus else 0, code.n)
    rows = range(focus[1] if focus else 0, h.shape[0])
    for _ in range(tries):
        errors = set()
        base = first + rng.randrange(1, commit - 2)
        while True:
            r = base if rng.random() < 0.6 else first + rng.randrange(1, commit - 2)
            if rng.random() < 0.3:
                errors.add((MEAS, r, rng.choice(rows)))
            else:
                errors.add((DATA, r, rng.choice(columns)))
            size = cluster_size(code, ptype, odd_checks(code, ptype, errors, first, commit),
                                commit)
            if variables[0] <= size[0] <= variables[1] and checks[0] <= size[1] <= checks[1]:
                return errors
            if size[0] > variables[1] or size[1] > checks[1]:
                break
    raise RuntimeError(f"no errors for {variables} variables and {checks} checks")


# =============================================================================
# Fixtures and checks
# =============================================================================

LONG = os.environ.get("TOL_LONG") == "1"


@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected tests."""
    binary = te.build_top_shared(BUILD)
    plans = [plan for group in te.selected_plans(request, sys.modules[__name__], LONG)
             for plan in group]
    batch = te.RestartBatch(binary, plans, jobs=int(os.environ.get("TOL_SIM_JOBS", "2")))
    yield batch
    batch.close()


def headers(outcome):
    return [te.header(record.beats) for _, _, record, _, _ in outcome.matched]


def osd_results(outcome):
    """(view, type, model OSD result) of every matched window type."""
    out = []
    for _, _, _, view, _ in outcome.matched:
        for p in (0, 1):
            result = view.types[p]["result"]
            if result.osd is not None and result.osd.ran:
                out.append((view, p, result))
    return out


def check_osd(outcome, code_name, expect_corrected=True):
    """GF(2) check of every OSD-corrected type, the OSD counters and IRQ bits."""
    checked = te.osd_windows_reproduce(outcome, code_object(code_name))
    te.note(f"{outcome.name}: {checked} OSD-corrected window types checked over GF(2)")
    if expect_corrected and not checked:
        outcome.fail(f"{outcome.name}: no window type was OSD_CORRECTED, the GF(2) check "
                     f"ran on nothing")
    heads = headers(outcome)
    corrected = sum(1 for h in heads if h["osd_corr_x"] or h["osd_corr_z"])
    failed = sum(1 for h in heads if h["osd_fail_x"] or h["osd_fail_z"])
    if len(outcome.models) == 1:
        missing = [addr for addr in OSD_COUNTERS + [bx.REG_IRQ_STATUS] if not outcome.reads(addr)]
        if missing:
            outcome.fail(f"{outcome.name}: no final read of "
                         f"{', '.join(te.register_name(addr) for addr in missing)}")
            return checked
        for addr, want in zip(OSD_COUNTERS, (corrected, failed)):
            seen = outcome.last_read(addr)
            if seen != want:
                outcome.fail(f"{outcome.name}: {te.register_name(addr)} reads {seen}, the "
                             f"records hold {want}")
        status = outcome.last_read(bx.REG_IRQ_STATUS)
        for bit, count in zip((bx.FAULT["OSD_CORRECTED"], bx.FAULT["OSD_FAILED"]),
                              (corrected, failed)):
            if bool((status >> bit) & 1) != bool(count):
                outcome.fail(f"{outcome.name}: IRQ_STATUS bit {bit} is {(status >> bit) & 1} "
                             f"with {count} windows of its class")
    return checked


def osd_finish(script, drain=True, settle=None):
    """Final reads of the OSD counters and the interrupt status beside the usual ones."""
    script.finish(drain=drain, settle=settle)
    for addr in OSD_COUNTERS:
        script.read(addr)
    script.read(bx.REG_IRQ_STATUS)
    return script


def osd_start(script, img):
    script.start(img)
    script.reg(bx.REG_IRQ_ENABLE, OSD_IRQ)
    return script


def check(outcome, extra=None):
    te.save_summary(outcome, extra)
    assert not outcome.failures, outcome.report()


_OUTCOMES = {}


def run_once(sims, plan, **options):
    if plan.name not in _OUTCOMES:
        _OUTCOMES[plan.name] = sims.run(plan, **options)
    return _OUTCOMES[plan.name]


def iteration_counts(outcome):
    return [(h["iter_x"], h["iter_z"]) for h in headers(outcome)]


# =============================================================================
# 1 Both schedules and restarts
# =============================================================================

SCHEDULES = {"layered": ALGO_OSD, "flooding": ALGO_OSD | te.ALGO_FLOODING}
NOISY = dict(sigma=0.30, rounds=48)
RESTARTS = dict(sigma=0.31, rounds=48, restarts=3, osc=3)


@functools.lru_cache(maxsize=None)
def plan_schedules(schedule):
    img = te.make_image("gross", 12, 6, NOISY["sigma"], [(bx.REG_CFG_ALGO, SCHEDULES[schedule])])
    source = te.stream("gross", NOISY["rounds"], stim.SEEDS["stats"], NOISY["sigma"])
    script = osd_start(te.Script(), img)
    osd_finish(script)
    return [te.Plan(f"osd_{schedule}", script, source.beats)]


def older_best(outcome):
    """OSD runs whose decisions came from a best state older than the newest posterior."""
    return [(view.number, p) for view, p, result in osd_results(outcome)
            if result.source is None and not result.osd.satisfied]


@pytest.mark.parametrize("schedule", list(SCHEDULES))
def test_schedules(sims, schedule):
    (plan,) = plan_schedules(schedule)
    outcome = sims.run(plan, latency_limit=BOUND)
    check_osd(outcome, "gross")
    failed = [h for h in headers(outcome) if h["osd_fail_x"] or h["osd_fail_z"]]
    older = older_best(outcome)
    te.note(f"{outcome.name}: {len(failed)} OSD failures, {len(older)} OSD runs on a best "
            f"state older than the newest posterior")
    if schedule == "flooding" and not older:
        outcome.fail("no OSD run took its decisions from an older best state")
    check(outcome)


@functools.lru_cache(maxsize=None)
def plan_restarts():
    r = RESTARTS
    extra = [(bx.REG_CFG_ITER, iter_config(24, r["restarts"], r["osc"])),
             (bx.REG_CFG_ALGO, ALGO_OSD)]
    img = te.make_image("gross", 12, 6, r["sigma"], extra)
    source = te.stream("gross", r["rounds"], stim.SEEDS["stats"], r["sigma"])
    script = osd_start(te.Script(), img)
    osd_finish(script)
    return [te.Plan("osd_restarts", script, source.beats)]


def test_restarts(sims):
    (plan,) = plan_restarts()
    outcome = sims.run(plan, latency_limit=BOUND)
    check_osd(outcome, "gross")
    restarted = [(view.number, p) for view, p, result in osd_results(outcome)
                 if result.restarts and not result.osd.satisfied]
    if not restarted:
        outcome.fail("no OSD run followed a restart")
    older = [key for key in older_best(outcome) if key in restarted]
    te.note(f"{outcome.name}: {len(restarted)} OSD runs after restarts, {len(older)} of "
            f"them on an older best state")
    check(outcome)


# =============================================================================
# 2 Cluster limits in zero-iteration windows
# =============================================================================

VARS, CHECKS = osd.OSD_VARS, osd.OSD_CHECKS

# window number, code, type, variable range, check range, reason
LIMITS = {
    "gross": [(0, (VARS, VARS), (0, CHECKS), None),
              (1, (VARS + 1, VARS + 1), (0, CHECKS), osd.FAIL_VARS),
              (2, (40, VARS), (0, CHECKS), None)],
    "paired": [(0, (0, VARS), (CHECKS, CHECKS), None),
               (1, (0, VARS), (CHECKS + 1, CHECKS + 1), osd.FAIL_CHECKS),
               (2, (VARS, VARS), (CHECKS, CHECKS), None)],
}
LIMIT_SEEDS = {"gross": 11, "paired": 12}
LIMIT_FOCUS = {"gross": None, "paired": (144, 72)}


def limit_errors(code_name):
    """Errors of every limit window and one with more than OSD_CHECKS seeds."""
    picker = random.Random(LIMIT_SEEDS[code_name])
    code = code_object(code_name)
    errors = set()
    for number, variables, checks, _ in LIMITS[code_name]:
        errors |= errors_of_size(code, 0, picker, 6 * number, variables, checks,
                                 focus=LIMIT_FOCUS[code_name])

    # every check of rounds 1, 3 and 5 of the next window lights up once
    first = 6 * len(LIMITS[code_name])
    for r in (1, 3, 5):
        for j in range(code.m(0)):
            errors.add((MEAS, first + r, j))
    return errors, first // 6


@functools.lru_cache(maxsize=None)
def plan_limits(code_name):
    errors, seeds_window = limit_errors(code_name)
    rounds = 6 * (seeds_window + 2) + 6
    source = code_stream(code_name, rounds, stim.SEEDS["small"], 0.0)
    beats = inject(source, code_object(code_name), 0, errors)
    img = code_image(code_name, 0.30, zero_registers())
    script = osd_start(te.Script(), img)
    osd_finish(script)
    return [te.Plan(f"osd_limits_{code_name}", script, beats,
                    extra=dict(seeds_window=seeds_window))]


@pytest.mark.parametrize("code_name", list(LIMITS))
def test_limits(sims, code_name):
    (plan,) = plan_limits(code_name)
    outcome = run_once(sims, plan, latency_limit=ZERO_LATENCY)
    results = {(view.number, p): result for view, p, result in osd_results(outcome)}
    for number, variables, checks, reason in LIMITS[code_name]:
        result = results.get((number, 0))
        where = f"{outcome.name}: window {number} X"
        if result is None:
            outcome.fail(f"{where}: OSD did not run in the model")
            continue
        if result.iterations:
            outcome.fail(f"{where}: {result.iterations} iterations, the case needs a "
                         f"zero-iteration window")
        got = result.osd
        if reason is not None:
            if got.reason != reason:
                outcome.fail(f"{where}: model reason {got.reason}, the case wants {reason}")
        elif got.failed and got.reason != osd.FAIL_INCONSISTENT:
            outcome.fail(f"{where}: model reason {got.reason} at the limit")
        elif not (variables[0] <= len(got.variables) <= variables[1]
                  and checks[0] <= len(got.checks) <= checks[1]):
            outcome.fail(f"{where}: model cluster of {len(got.variables)} variables and "
                         f"{len(got.checks)} checks, the case wants {variables} and {checks}")
    seeds = results.get((plan.extra["seeds_window"], 0))
    if seeds is None or seeds.osd.reason != osd.FAIL_CHECKS \
            or len(seeds.osd.seeds) <= CHECKS:
        outcome.fail(f"{outcome.name}: window {plan.extra['seeds_window']} does not fail on "
                     f"more than {CHECKS} seeds")
    heads = headers(outcome)
    if any(h["iter_x"] for h in heads):
        outcome.fail(f"{outcome.name}: iterations {iteration_counts(outcome)}, every window "
                     f"should stop before its first iteration")
    check_osd(outcome, code_name)
    check(outcome)


# =============================================================================
# 3 Weight-8 columns with noise
# =============================================================================

# The X samples of the paired block, data and ancilla, are noisier than the
# rest, so that its weight-8 columns reach the clusters.
WEIGHT8 = dict(sigma=0.30, block_sigma=0.40, rounds=36)


@functools.lru_cache(maxsize=None)
def plan_weight8():
    w = WEIGHT8
    code = paired_code()
    img = code_image("paired", w["sigma"], [(bx.REG_CFG_ALGO, ALGO_OSD)])
    sigma_x = np.full(code.n + code.m(0), w["sigma"])
    gross = codes.get("gross")
    sigma_x[gross.n:code.n] = w["block_sigma"]
    sigma_x[code.n + gross.m(0):] = w["block_sigma"]
    source = stim.generate(code, w["rounds"], stim.SEEDS["nominal"], sigma_x=sigma_x,
                           sigma_z=w["sigma"], start_cycle=te.START)
    script = osd_start(te.Script(), img)
    osd_finish(script)
    return [te.Plan("osd_weight8", script, source.beats)]


def test_weight8(sims):
    (plan,) = plan_weight8()
    outcome = sims.run(plan, latency_limit=BOUND)
    colw = [(value >> COLW_LSB) & 0xF for addr, value in code_image("paired").registers
            if addr in (bx.REG_CODE_X, bx.REG_CODE_Z)]
    if colw[:1] != [8]:
        outcome.fail(f"COLW of the image is {colw}, expected 8 for X")
    heavy = [(view.number, p) for view, p, result in osd_results(outcome)
             if p == 0 and any(kind == DATA and index >= 144
                               for kind, _, index in result.osd.variables)]
    if not heavy:
        outcome.fail("no OSD cluster held a weight-8 column")
    check_osd(outcome, "paired")
    check(outcome)


# =============================================================================
# 4 Committed residual beside uncommitted ones (DR-15)
# =============================================================================

def residual_errors():
    """Window 1 (rounds 6 to 17): a data error in round 8 and, in its
    uncommitted rounds, two single errors in round 16 and a time-like chain
    of one check over rounds 14 to 17."""
    code = te.code_of("gross")
    h = code.h(0)
    chain_check = 40
    errors = {(DATA, 8, 17), (DATA, 16, 60), (DATA, 16, 101)}
    errors |= {(MEAS, r, chain_check) for r in (14, 15, 16)}
    assert not set(np.flatnonzero(h[:, 17])) & {chain_check}
    return errors


@functools.lru_cache(maxsize=None)
def plan_residuals():
    source = te.stream("gross", 30, stim.SEEDS["small"], 0.0)
    beats = inject(source, te.code_of("gross"), 0, residual_errors())
    img = te.make_image("gross", 12, 6, 0.30, zero_registers())
    script = osd_start(te.Script(), img)
    osd_finish(script)
    return [te.Plan("osd_residuals", script, beats)]


def test_residuals(sims):
    (plan,) = plan_residuals()
    outcome = sims.run(plan, latency_limit=ZERO_LATENCY)
    results = {(view.number, p): result for view, p, result in osd_results(outcome)}
    result = results.get((1, 0))
    if result is None or not result.osd.corrected:
        outcome.fail(f"window 1 X is not OSD_CORRECTED in the model: "
                     f"{result.osd.fields if result else None}")
    elif any(t >= 6 for _, t in result.osd.checks):
        outcome.fail("window 1 X took a cluster check of an uncommitted round")
    check_osd(outcome, "gross")
    check(outcome)


# =============================================================================
# 5 Errors in erased rounds (DR-16)
# =============================================================================

# A data error in round 5, seen in its data sample, sets syndrome bits that
# the erased design rounds 7 and 8 (a tag jump before stream round 7) report
# as 0. Window 1 (design rounds 6 to 17) then has seeds in rounds 7 and 9,
# and the cheapest fix flips f(j,7) and f(j,8) of the erased rounds.
ERASED = dict(jump_at=7, skip=2, rounds=30, errors=((DATA, 5, 5),))


def erased_beats(sigma=0.0, seed=stim.SEEDS["small"]):
    jump = F("tag_jump", ERASED["jump_at"], value=ERASED["skip"])
    source = te.stream("gross", ERASED["rounds"], seed, sigma, faults=(jump,))
    errors = set(ERASED["errors"])
    return inject(source, te.code_of("gross"), 0, errors, visible=errors)


@functools.lru_cache(maxsize=None)
def plan_erased(mode):
    if mode == "zero":
        img = te.make_image("gross", 12, 6, 0.30, zero_registers())
    else:
        img = te.make_image("gross", 12, 6, 0.30, [(bx.REG_CFG_ALGO, ALGO_OSD),
                                                    (bx.REG_CFG_ITER, iter_config(1))])
    script = osd_start(te.Script(), img)
    osd_finish(script)
    return [te.Plan(f"osd_erased_{mode}", script, erased_beats())]


def erased_flips(outcome):
    """OSD-corrected window types that flipped a variable of an erased round."""
    out = []
    for view, p, result in osd_results(outcome):
        if not result.osd.corrected:
            continue
        stream = outcome.models[0].all_streams[view.stream]
        erased = {t for t in range(view.length) if stream.rounds[view.first + t].erased}
        if any(t in erased for _, t, _ in result.osd.flips):
            out.append((view, p, result))
    return out


@pytest.mark.parametrize("mode", ["zero", "layered"])
def test_erased(sims, mode):
    (plan,) = plan_erased(mode)
    outcome = sims.run(plan, latency_limit=ZERO_LATENCY if mode == "zero" else BOUND)
    found = erased_flips(outcome)
    if mode == "zero":
        found = [item for item in found if item[2].iterations == 0]
    else:
        found = [item for item in found if item[2].iterations
                 and item[2].source is not None]
    if not found:
        outcome.fail(f"no {mode} window OSD-flipped a variable of an erased round")
    check_osd(outcome, "gross")
    check(outcome)


# =============================================================================
# 6 Drain with a seed in the final window's last round (DR-17)
# =============================================================================

DRAIN_ROUNDS = 28


@functools.lru_cache(maxsize=None)
def plan_drain_last_round():
    source = te.stream("gross", DRAIN_ROUNDS, stim.SEEDS["small"], 0.0)
    last = DRAIN_ROUNDS - 1
    errors = {(MEAS, last, 3), (MEAS, last, 50), (DATA, last, 31)}
    beats = inject(source, te.code_of("gross"), 0, errors)
    img = te.make_image("gross", 12, 6, 0.30, zero_registers())
    script = osd_start(te.Script(), img)
    osd_finish(script)
    return [te.Plan("osd_drain_last_round", script, beats)]


def test_drain_last_round(sims):
    (plan,) = plan_drain_last_round()
    outcome = sims.run(plan, latency_limit=ZERO_LATENCY)
    finals = [(view, p, result) for view, p, result in osd_results(outcome)
              if view.final and p == 0]
    if not finals:
        outcome.fail("no final window ran OSD")
    for view, p, result in finals:
        last = view.length - 1
        if not any(t == last for _, t in result.osd.seeds):
            outcome.fail(f"final window {view.number} has no seed in its last round")
        if not result.osd.corrected:
            outcome.fail(f"final window {view.number} is not OSD_CORRECTED: "
                         f"{result.osd.fields}")
        if any(t >= view.length for _, t in result.osd.checks):
            outcome.fail(f"final window {view.number} took a check beyond its length")
    check_osd(outcome, "gross")
    check(outcome)


# =============================================================================
# 7 Flush and swap request during OSD
# =============================================================================

# A base run gives the first record beat of window 3. Further runs place a
# flush or a swap request that many cycles before it, which in a
# zero-iteration window with a cluster near OSD_VARS falls in the OSD run.
# The other image (OSD off, another noise table) is staged early, because its
# writes take about 3,000 cycles.
BESIDE_WINDOW = 3
BESIDE_OFFSETS = (150, 300, 450, 600)


def beside_source():
    code = te.code_of("gross")
    errors = set()
    picker = random.Random(21)
    for number in range(BESIDE_WINDOW + 2):
        errors |= errors_of_size(code, 0, picker, 6 * number, (VARS - 6, VARS), (0, CHECKS))
    source = te.stream("gross", 36, stim.SEEDS["small"], 0.0)
    return inject(source, code, 0, errors)


def beside_plan(kind=None, at=None):
    img = te.make_image("gross", 12, 6, 0.30, zero_registers())
    other = te.make_image("gross", 12, 6, 0.24, zero_registers(ALPHA))
    script = osd_start(te.Script(), img)
    beats = beside_source()
    if kind == "flush":
        script.until(at).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH)
        script.wait(200).reg(bx.REG_CTRL, CTRL_ENABLE)
    elif kind == "swap":
        script.stage(other)
        script.until(at).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    osd_finish(script)
    name = "osd_beside_base" if kind is None else f"osd_beside_{kind}_{at}"
    return te.Plan(name, script, beats)


@functools.lru_cache(maxsize=None)
def plan_flush_and_swap():
    return [beside_plan()]


# test_top_random derives its model from this name
ObservedModel = te.ObservedModel


def test_flush_and_swap(sims):
    (base_plan,) = plan_flush_and_swap()
    base = sims.run(base_plan, latency_limit=ZERO_LATENCY)
    firsts = [record.first for _, _, record, view, _ in base.matched
              if view.number == BESIDE_WINDOW]
    if not firsts:
        base.fail(f"the base run left no record of window {BESIDE_WINDOW}")
        check(base)
    plans = [beside_plan(kind, firsts[0] - base.log.go - offset)
             for kind in ("flush", "swap") for offset in BESIDE_OFFSETS]
    for plan in plans:
        sims.submit(plan)
    failures = list(base.failures)
    abandoned = 0
    for plan in plans:
        log, seconds, problems = sims.submit(plan).result()
        outcome = te.evaluate(plan.name, log, replay=te.observed_replay)
        outcome.failures[:0] = [f"{plan.name}: {p}" for p in problems]
        te.note(outcome.summary())
        numbers = [view.number for _, _, _, view, _ in outcome.matched if view.stream == 0]
        if "flush" in plan.name:
            if BESIDE_WINDOW in numbers:
                te.note(f"{plan.name}: window {BESIDE_WINDOW} finished before the flush")
            else:
                abandoned += 1
            if not any(view.stream == 1 for _, _, _, view, _ in outcome.matched):
                outcome.fail(f"{plan.name}: no record of the stream after the flush")
        elif BESIDE_WINDOW not in numbers:
            outcome.fail(f"{plan.name}: window {BESIDE_WINDOW} left no record around the "
                         f"swap request")
        check_osd(outcome, "gross")
        failures += outcome.failures
    if not abandoned:
        failures.append(f"no flush abandoned window {BESIDE_WINDOW}")
    assert not failures, "\n".join(failures[:40])


# =============================================================================
# 8 Swap with column weight 9
# =============================================================================

def colw_registers(img, colw):
    out = []
    for addr, value in img.registers:
        if addr == bx.REG_CODE_X:
            value = (value & ~(0xF << COLW_LSB)) | (colw << COLW_LSB)
        out.append((addr, value))
    return out


@functools.lru_cache(maxsize=None)
def plan_colw9():
    script = te.Script()
    for algo in (ALGO_OSD, ALPHA):
        img = te.make_image("gross", 12, 6, 0.30, [(bx.REG_CFG_ALGO, algo)])
        script.stage(img)
        for addr, value in colw_registers(img, 9):
            script.reg(addr, value)
        script.reg(bx.REG_CTRL, CTRL_SWAP).poll(bx.REG_CTRL, CTRL_SWAP, 0)
        script.read(bx.REG_STATUS)
        script.read(bx.REG_COUNTER0 + 4 * bx.FAULT["SWAP_REFUSE"])
        script.read(bx.REG_CODE_X)
    source = te.stream("gross", 18, stim.SEEDS["nominal"], 0.30)
    script.reg(bx.REG_CTRL, CTRL_ENABLE).go()
    script.finish()
    return [te.Plan("osd_colw9", script, source.beats)]


def test_colw9(sims):
    (plan,) = plan_colw9()
    outcome = sims.run(plan, latency_limit=BOUND)
    status = [entry[2] for entry in outcome.reads(bx.REG_STATUS)]
    if len(status) < 2:
        outcome.fail(f"{len(status)} STATUS reads logged")
    else:
        refused, accepted = status[0], status[1]
        if not refused & 4 or (refused >> 3) & 7 != REFUSAL_OSD:
            outcome.fail(f"STATUS {refused:08x} after the swap with OSD and COLW 9, expected "
                         f"SWAP_REFUSED with REFUSAL {REFUSAL_OSD}")
        if accepted & 4 or not accepted & 1:
            outcome.fail(f"STATUS {accepted:08x} after the swap without OSD, expected "
                         f"accepted")
    if not headers(outcome):
        outcome.fail("no record after the accepted swap")
    check(outcome)


# =============================================================================
# 9 Worst-case latency with OSD
# =============================================================================

WORST = dict(sigma=0.40, rounds=30, bursts=(18,), skip=6, overflow=(24,),
             faults=(F("corrupt_tag", 8, beat=10, bit=0),
                     F("corrupt_tag", 15, beat=40, bit=13)))


def burst_after(source, bursts):
    """Beats with each burst's rounds sent right after the round before."""
    beats = list(source.beats)
    for at in bursts:
        end = max(b.cycle for b, o in zip(beats, source.origin) if o["round"] == at - 1)
        begin = min(b.cycle for b, o in zip(beats, source.origin) if o["round"] == at)
        shift = begin - end - 4
        beats = [stim.Beat(b.cycle - shift, b.tdata, b.tuser, b.tlast) if o["round"] >= at
                 else b for b, o in zip(beats, source.origin)]
    return beats


@functools.lru_cache(maxsize=None)
def plan_worst_case():
    w = WORST
    img = te.make_image("gross", 12, 6, w["sigma"], [(bx.REG_CFG_ITER, iter_config(24, 15)),
                                                       (bx.REG_CFG_ALGO, ALGO_OSD)])
    jumps = tuple(F("tag_jump", at, value=w["skip"]) for at in w["bursts"])
    source = te.stream("gross", w["rounds"], stim.SEEDS["faults"], w["sigma"],
                       faults=w["faults"] + jumps)
    beats = burst_after(source, w["bursts"])
    script = osd_start(te.Script(), img)
    script.drain(beats[-1].cycle + 8)
    script.poll(bx.REG_CTRL, CTRL_DRAIN, 0)
    osd_finish(script, drain=False, settle=64)
    return [te.Plan("osd_worst", script, beats)]


def test_worst_case(sims):
    (plan,) = plan_worst_case()
    outcome = sims.run(plan, latency_limit=BOUND,
                       overflow=lambda segment, stream, number: number in WORST["overflow"])
    heads = headers(outcome)
    if any(h["conv_x"] or h["conv_z"] for h in heads):
        outcome.fail("a window converged, the run is no longer the worst case")
    if not any(h["budget_x"] or h["budget_z"] for h in heads):
        outcome.fail("no window was budget-limited")
    if not any(te.osd_ran(h, 0) or te.osd_ran(h, 1) for h in heads):
        outcome.fail("OSD ran in no window")
    largest = max((entry[2] for entry in outcome.latencies), default=None)
    te.note(f"{outcome.name}: largest latency {largest} cycles against the bound of 4,608, "
            f"iterations X/Z per window {iteration_counts(outcome)}")
    check_osd(outcome, "gross", expect_corrected=False)
    check(outcome, dict(largest_latency=largest, iterations=iteration_counts(outcome)))


# =============================================================================
# 10 Columns in no check
# =============================================================================

# Qubits 144 to 151 are in no check of either type, and their data samples
# are set to a flip in the three rounds from each round of FLIPPED, so their
# priors are negative there. The sweep never reads them, and each mode reads them out
# from the best bit: after OSD, or after restarts that leave the best state
# older than the newest posterior.
EMPTY = dict(extra=8, rounds=30, sigma=0.30, flipped=(3, 10, 17))
EMPTY_MODES = {"osd": [(bx.REG_CFG_ALGO, ALGO_OSD)],
               "restarts": [(bx.REG_CFG_ALGO, ALPHA), (bx.REG_CFG_ITER, iter_config(24, 3, 3))]}


@functools.lru_cache(maxsize=None)
def empty_code():
    gross = codes.get("gross")
    pad = np.zeros((gross.hx.shape[0], EMPTY["extra"]), np.uint8)
    return codes.Code("gross-empty", np.hstack([gross.hx, pad]), np.hstack([gross.hz, pad]),
                      "columns in no check")


@functools.lru_cache(maxsize=None)
def empty_tables():
    return compiler.compile_pair(empty_code())


@functools.lru_cache(maxsize=None)
def plan_empty_columns(mode):
    code = empty_code()
    img = te.image_of(code, empty_tables(), 12, 6, EMPTY["sigma"], EMPTY_MODES[mode])
    source = stim.generate(code, EMPTY["rounds"], stim.SEEDS["stats"], sigma_x=EMPTY["sigma"],
                           sigma_z=EMPTY["sigma"], start_cycle=te.START)
    flipped = {q: ONE for q in range(code.n - EMPTY["extra"], code.n)}
    rounds = {r for first in EMPTY["flipped"] for r in range(first, first + 3)}
    beats = source.beats
    for ptype in (0, 1):
        beats = te.patch_samples(beats, source.origin, ptype, rounds, flipped)
    script = osd_start(te.Script(), img)
    osd_finish(script)
    return [te.Plan(f"osd_empty_{mode}", script, beats)]


def empty_readouts(outcome):
    """Committed e(q,t) of the columns in no check against their prior signs.

    Returns the committed decisions checked, the negative ones among them,
    and the windows whose readout of such a column came from the best bit.
    """
    code = empty_code()
    first = code.n - EMPTY["extra"]
    checked, negative, from_best = 0, 0, 0
    for _, _, _, view, _ in outcome.matched:
        for p in (0, 1):
            types = view.types[p]
            result = types["result"]
            e = np.asarray(types["e"], dtype=np.uint8)
            prior = np.asarray(types["prior"])
            for t in range(view.commit):
                for q in range(first, code.n):
                    want = int(prior[t * code.n + q] < 0)
                    checked += 1
                    negative += want
                    if e[t][q] != want:
                        outcome.fail(f"{outcome.name}: window {view.number} type {'XZ'[p]} "
                                     f"commits e({q},{t}) = {e[t][q]} in the model, its prior "
                                     f"gives {want}")
            if (result.osd is not None and result.osd.ran) or result.source is None:
                from_best += 1
    return checked, negative, from_best


@pytest.mark.parametrize("mode", list(EMPTY_MODES))
def test_empty_columns(sims, mode):
    (plan,) = plan_empty_columns(mode)
    outcome = sims.run(plan)
    checked, negative, from_best = empty_readouts(outcome)
    te.note(f"{outcome.name}: {checked} committed decisions of columns in no check, "
            f"{negative} from negative priors, {from_best} window types read from the best bit")
    if not negative or not from_best:
        outcome.fail(f"{outcome.name}: {negative} negative priors of columns in no check and "
                     f"{from_best} window types read from the best bit, so the readout of "
                     f"such a column was not tested")
    te.osd_windows_reproduce(outcome, empty_code())
    check(outcome, dict(checked=checked, negative=negative, from_best=from_best))


# =============================================================================
# 11 The GF(2) check itself
# =============================================================================

def test_checker_catches_osd_faults():
    """An ideal log passes the OSD check, and one flipped correction bit fails it."""
    (plan,) = plan_schedules("layered")
    img = te.make_image("gross", 12, 6, NOISY["sigma"], [(bx.REG_CFG_ALGO, ALGO_OSD)])
    ideal = te.synthetic_log(img, plan.beats)
    outcome = te.evaluate("osd_checker_ideal", ideal)
    checked = te.osd_windows_reproduce(outcome, te.code_of("gross"))
    assert not outcome.failures, outcome.report()
    assert checked, "no OSD-corrected window in the ideal log"

    # flip qubit 0 of the X net correction of the first OSD-corrected record
    target = next(i for i, (_, _, record, _, _) in enumerate(outcome.matched)
                  if te.header(record.beats)["osd_corr_x"])
    record = outcome.matched[target][2]
    planted = te.Record(list(record.beats), record.first, record.last, True)
    planted.beats[2] ^= 1
    entry = outcome.matched[target]
    outcome.matched[target] = (entry[0], entry[1], planted, entry[3], entry[4])
    outcome.failures = []
    te.osd_windows_reproduce(outcome, te.code_of("gross"))
    assert any("miss the committed detectors" in text for text in outcome.failures), \
        outcome.failures
