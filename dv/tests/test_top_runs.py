# =============================================================================
# test_top_runs.py : tol_top message words, restarts and OSD readout
# =============================================================================
"""Top-level runs of iterations back to back, of restarts and of OSD.

Every record is compared with the bit-exact block model, replayed at the
instance size of its build. The small instance is the one of the proofs
(N_MAX 8, M_MAX 8, W_MAX 3, G_MAX 4, K_MAX 4, NCP 1, MSG_WORDS 64).
"""

import functools
import sys
import os

import numpy as np
import pytest

import topenv as te
import vsim
from tolmodel import bitexact as bx
from tolmodel import codes, compiler, stim

SMALL_PARAMS = dict(N_MAX=8, M_MAX=8, W_MAX=3, G_MAX=4, K_MAX=4, NCP=1, MSG_WORDS=64)
SMALL = compiler.Params.small()
FULL = compiler.Params()

ALGO_SP = 1
ALGO_OSD = 4


def algo(alpha=12, beta=0, sum_product=False, flooding=False, osd=False):
    return ((alpha << 4) | (beta << 12) | (ALGO_SP if sum_product else 0)
            | (te.ALGO_FLOODING if flooding else 0) | (ALGO_OSD if osd else 0))


def iter_config(cap, restarts=0, osc=0):
    return cap | (restarts << 8) | (osc << 16)


def css_code(name, n, rows_x, rows_z):
    """Code from the supports of its X and Z checks."""
    h = []
    for rows in (rows_x, rows_z):
        matrix = np.zeros((len(rows), n), dtype=np.uint8)
        for j, row in enumerate(rows):
            matrix[j, row] = 1
        h.append(matrix)
    return codes.Code(name, *h)


# =============================================================================
# Builds, replay and batches
# =============================================================================

def build(small):
    sources = vsim.testbench_sources("tol_top", "tb_top")
    jobs = os.environ.get("TOL_BUILD_JOBS", "2")
    if small:
        return vsim.build("tb_top", sources, "top_runs_small", params=SMALL_PARAMS,
                          extra=["-j", jobs])
    return vsim.build("tb_top", sources, "top_runs_full", extra=["-j", jobs])


class SizedBatch(te.SeededBatch):
    """Runs of one build, compared with a model of that build's size."""

    def __init__(self, binary, plans, sizes, jobs=None):
        self.replay = functools.partial(te.replay_with_design_budget, params=sizes)
        super().__init__(binary, plans, jobs)

    def run(self, plan, timed=False, latency_limit=None, overflow=None):
        log, seconds, problems = self.submit(plan).result()
        outcome = te.evaluate(plan.name, log, timed, latency_limit, overflow,
                              replay=self.replay)
        outcome.sim_seconds = seconds
        outcome.failures[:0] = [f"{plan.name}: {problem}" for problem in problems]
        te.note(outcome.summary())
        return outcome


@pytest.fixture(scope="module")
def sims(request):
    """Build what the selected tests need and start their simulations."""
    plans = [plan for group in te.selected_plans(request, sys.modules[__name__])
             for plan in group]
    jobs = int(os.environ.get("TOL_SIM_JOBS", "2"))
    batches = {}
    for small in (False, True):
        chosen = [plan for plan in plans if plan.extra["small"] == small]
        if chosen:
            sizes = bx.Sizes.of(SMALL if small else FULL)
            batches[small] = SizedBatch(build(small), chosen, sizes, jobs)
    yield batches
    for batch in batches.values():
        batch.close()


def run(sims, plan):
    return sims[plan.extra["small"]].run(plan)


def check(outcome):
    te.save_summary(outcome)
    assert not outcome.failures, outcome.report()


def plan_of(name, code, tables, registers, rounds, seed, sigma, small, round_period=0,
            image_sigma=None):
    """Plan of one stream of a code, drained at its end."""
    w, c = tables[0].w, tables[0].c
    img = te.image_of(code, tables, w, c, image_sigma or sigma, registers)
    source = stim.generate(code, rounds, seed, sigma_x=sigma, sigma_z=sigma,
                           round_period=round_period, start_cycle=te.START)
    script = te.Script().start(img)
    script.finish()
    return te.Plan(name, script, source.beats, extra=dict(small=small))


def model_results(outcome, ptype):
    """(window view, DecodeResult) of one type over every window of the model."""
    return [(view, view.types[ptype]["result"]) for model in outcome.models
            for view in model.windows]


# =============================================================================
# Message words of iterations back to back
# =============================================================================
# Rows of weight 3 take two data slots, so every group has three slot words
# per round. Rounds are sent back to back and a drain follows, so every
# window runs its iterations at full rate and the final window is shorter
# than W. CODE_26 has 66 slot words per iteration in each engine at W 11,
# CODE_26_ODD 99, and CODE_8 has 30 (X) and 27 (Z) at W 3.

CODE_26 = css_code("rows26", 26, [
    [5, 7, 25], [15, 18, 22], [9, 10, 25], [6, 11, 23], [4, 10], [11, 14], [0, 16],
    [3, 9, 20], [3, 23], [15, 17, 22], [13, 18], [5, 8, 17]], [
    [19, 24], [2, 19, 24], [2, 15, 22], [0, 1, 16], [1, 12], [0, 16, 21], [5, 7, 8],
    [15, 22], [6, 11, 14], [12, 21]])

CODE_26_ODD = css_code("rows26odd", 26, [
    [2, 6, 7], [2, 8], [4, 17, 24], [5, 6, 17], [3, 19], [10, 16, 23], [4, 8],
    [7, 22, 24], [15, 21], [10, 15], [11, 14, 22], [11, 20]], [
    [1, 12, 13], [9, 18], [0, 13, 18], [16, 23, 25], [0, 16, 23], [9, 12, 25],
    [11, 14, 20], [1, 3, 19], [3, 19]])

CODE_8 = css_code("rows8", 8, [[4, 5, 6], [0, 3, 4], [2, 3], [5, 7]],
                  [[0, 2, 3], [5, 6, 7], [0, 4, 6]])

MESSAGE_CASES = {
    "w11": dict(code=CODE_26, w=11, c=10, rounds=23, small=False),
    "w11_odd": dict(code=CODE_26_ODD, w=11, c=10, rounds=23, small=False),
    "w8": dict(code=CODE_26, w=8, c=5, rounds=20, small=False),
    "small_w3": dict(code=CODE_8, w=3, c=2, rounds=12, small=True),
}
MESSAGE_SIGMA = 0.40
MESSAGE_SEED = 0x7011_0201

# A round of 26 qubits takes 11 cycles, so the round tokens must come faster
RATE_BACK_TO_BACK = 4 | (15 << 16)


@functools.lru_cache(maxsize=None)
def plan_message_words(case):
    spec = MESSAGE_CASES[case]
    params = SMALL if spec["small"] else FULL
    tables = compiler.compile_pair(spec["code"], spec["w"], spec["c"], params)
    registers = [(bx.REG_CFG_ALGO, algo(sum_product=True)),
                 (bx.REG_CFG_ITER, iter_config(4)),
                 (bx.REG_CFG_RATE, RATE_BACK_TO_BACK)]
    return [plan_of(f"runs_message_{case}", spec["code"], tables, registers, spec["rounds"],
                    MESSAGE_SEED, MESSAGE_SIGMA, spec["small"])]


@pytest.mark.parametrize("case", list(MESSAGE_CASES))
def test_message_words(sims, case):
    """Every slot word of every iteration reaches the next, as section 6 defines."""
    (plan,) = plan_message_words(case)
    outcome = run(sims, plan)
    spec = MESSAGE_CASES[case]
    views = [view for model in outcome.models for view in model.windows]
    if not any(view.final and view.length < spec["w"] for view in views):
        outcome.fail("no final window shorter than W")
    runs = [result.iterations for p in (0, 1) for _, result in model_results(outcome, p)]
    if not any(count >= 2 for count in runs):
        outcome.fail("no window ran two iterations, none was followed by another")
    check(outcome)


# =============================================================================
# Restarts on oscillation
# =============================================================================
# One check per type on all four qubits, so every iteration has three
# checks per type and a run that keeps one of them unsatisfied oscillates.
# The restart is decided while the next iteration is in flight, and the
# checks that iteration took before it was aborted belong to no count.

CODE_4 = css_code("single4", 4, [[0, 1, 2, 3]], [[0, 1, 2, 3]])

# OSC 1 needs another stream to take a restart with an unsatisfied check in
# flight. The full size runs only the OSC 2 case, because it is slow.
RESTART_ROUNDS = 16
RESTART_SEEDS = {1: 0x7011_0303, 2: 0x7011_0301, 3: 0x7011_0301, 4: 0x7011_0301}
RESTART_CASES = {**{f"small_osc{osc}": dict(small=True, osc=osc) for osc in RESTART_SEEDS},
                 "full_osc2": dict(small=False, osc=2)}

# Data errors at about 0.15 per round (sigma 0.35), ancillas and image at 0.45
RESTART_SIGMA_DATA = 0.35
RESTART_SIGMA = 0.45


@functools.lru_cache(maxsize=None)
def plan_restart_counts(case):
    spec = RESTART_CASES[case]
    params = SMALL if spec["small"] else FULL
    tables = compiler.compile_pair(CODE_4, 3, 1, params)
    registers = [(bx.REG_CFG_ALGO, algo()),
                 (bx.REG_CFG_ITER, iter_config(6, 9, spec["osc"]))]
    img = te.image_of(CODE_4, tables, 3, 1, RESTART_SIGMA, registers)
    sigma = stim.sigma_array(CODE_4, 0, RESTART_SIGMA_DATA, RESTART_SIGMA)
    source = stim.generate(CODE_4, RESTART_ROUNDS, RESTART_SEEDS[spec["osc"]], sigma_x=sigma,
                           sigma_z=sigma, start_cycle=te.START)
    script = te.Script().start(img)
    script.finish()
    return [te.Plan(f"runs_restart_{case}", script, source.beats,
                    extra=dict(small=spec["small"]))]


@pytest.mark.parametrize("case", list(RESTART_CASES))
def test_restart_counts(sims, case):
    """A run that follows a restart counts only its own checks (sections 6.3, 6.5)."""
    (plan,) = plan_restart_counts(case)
    outcome = run(sims, plan)
    ended = [entry["end"] for p in (0, 1) for _, result in model_results(outcome, p)
             for entry in result.runs[:-1]]
    if "oscillation" not in ended:
        outcome.fail(f"no run of the model was restarted on oscillation: {sorted(set(ended))}")
    check(outcome)


# =============================================================================
# Post-processing of an older best state
# =============================================================================
# In both cases every iteration leaves the same count, so the best state is
# the earliest one and the window runs on past it. The reliability of the
# cluster must then come from the newest posterior, and ordering by the
# copy or prior that still holds the best state flips another variable.

OSD_CASES = {
    "layered": dict(
        code=css_code("older5", 5, [[2, 3, 4], [2, 3, 4], [0, 1], [0, 1]],
                      [[3, 4], [2, 3], [0, 1]]),
        algo=algo(osd=True), cap=2, seed=3, period=768),
    "flooding": dict(
        code=css_code("older8", 8, [[3, 6], [1, 6], [2, 5]],
                      [[0, 7], [4, 7], [0, 4], [1, 3, 6]]),
        algo=algo(alpha=9, beta=5, flooding=True, osd=True), cap=9, seed=0, period=2400),
}
OSD_SIGMA = 0.40
OSD_ROUNDS = 12


@functools.lru_cache(maxsize=None)
def plan_osd_older_state(case):
    spec = OSD_CASES[case]
    tables = compiler.compile_pair(spec["code"], 2, 1, SMALL)
    registers = [(bx.REG_CFG_ALGO, spec["algo"]), (bx.REG_CFG_ITER, iter_config(spec["cap"]))]
    img = te.image_of(spec["code"], tables, 2, 1, OSD_SIGMA, registers)
    source = stim.generate(spec["code"], OSD_ROUNDS, spec["seed"], sigma_x=OSD_SIGMA,
                           sigma_z=OSD_SIGMA, round_period=spec["period"],
                           start_cycle=te.START)
    script = te.Script().start(img)
    script.finish()
    return [te.Plan(f"runs_osd_{case}", script, source.beats, extra=dict(small=True))]


@pytest.mark.parametrize("case", list(OSD_CASES))
def test_osd_older_state(sims, case):
    """OSD reliability from the newest posterior when the best state is older (6.7)."""
    (plan,) = plan_osd_older_state(case)
    outcome = run(sims, plan)
    older = [(view.number, "XZ"[p]) for p in (0, 1) for view, result in model_results(outcome, p)
             if result.source is None and result.osd is not None and result.osd.flips]
    if not older:
        outcome.fail("OSD flipped no variable of a state older than the last iteration")
    te.note(f"{outcome.name}: OSD of an older state flips in windows {older}")
    check(outcome)
