# =============================================================================
# test_top_modes.py : tol_top decoding modes, degenerate errors, governor
# =============================================================================
"""Top-level tests of the decoding modes and the latency governor.

Every run is replayed on the bit-exact block model and compared record by
record, and the latency of every window is measured from its deadline start
against CFG_LATENCY.BOUND. Windows flagged converged are checked over GF(2).
Run the file on one worker (``--dist loadfile``, as ``make test`` does),
because its simulations start together on first use. The longer variants
need TOL_LONG=1.
"""

import functools
import os
import sys

import galois
import numpy as np
import pytest

import topenv as te
from topenv import BOUND, CTRL_DRAIN, CTRL_ENABLE, CTRL_FLUSH, START
from tolmodel import bitexact as bx
from tolmodel import stim

LONG = os.environ.get("TOL_LONG") == "1"
BUILD = "top_modes"
F = stim.Fault
GF2 = galois.GF(2)

ALGO_SP = 1
ALPHA = 12 << 4
ZERO = 256


def iter_config(cap=24, restarts=0, osc=0):
    return cap | (restarts << 8) | (osc << 16)


# =============================================================================
# Fixtures and helpers
# =============================================================================

@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected tests."""
    binary = te.build_top_shared(BUILD)
    plans = [plan for group in te.selected_plans(request, sys.modules[__name__], LONG)
             for plan in group]
    batch = te.RestartBatch(binary, plans,
                           jobs=int(os.environ.get("TOL_SIM_JOBS", "2")))
    yield batch
    batch.close()


def check(outcome, extra=None):
    te.save_summary(outcome, extra)
    assert not outcome.failures, outcome.report()


def headers(outcome):
    return [te.header(record.beats) for _, _, record, _, _ in outcome.matched]


def counter(outcome, name):
    return outcome.last_read(bx.REG_COUNTER0 + 4 * bx.FAULT[name])


def largest_latency(outcome):
    return max((entry[2] for entry in outcome.latencies), default=None)


def check_gf2(outcome, expect_some):
    """GF(2) check of every converged window type; returns the count."""
    checked = te.converged_windows_reproduce(outcome, te.code_of("gross"))
    te.note(f"{outcome.name}: {checked} converged window types checked over GF(2)")
    if expect_some and not checked:
        outcome.fail(f"{outcome.name}: no window type converged, the GF(2) check ran "
                     f"on nothing")
    return checked


def check_latency_register(outcome, bound=BOUND):
    """LATENCY_MAX read at the end against the latencies of its segment.

    It must lie in the range that the measured windows allow (see
    topenv.latency_register_range) and, with the output ready, within the
    bound, since it is the design's own figure of the same latency.
    """
    low, high = te.latency_register_range(outcome)
    if low is None:
        outcome.fail(f"{outcome.name}: no window to measure")
        return None
    seen = outcome.last_read(bx.REG_LATENCY_MAX)
    if not low <= seen <= high:
        outcome.fail(f"{outcome.name}: LATENCY_MAX reads {seen}, the windows allow "
                     f"{low} to {high}")
    if bound is not None and seen > bound:
        outcome.fail(f"{outcome.name}: LATENCY_MAX reads {seen}, above the bound {bound}")
    return seen


def burst_after(source, bursts):
    """Beats with the rounds from each burst on sent right after the round before.

    With a tag jump at each burst round, the erased rounds of the jump enter
    a few cycles after the previous round closed.
    """
    beats = list(source.beats)
    for at in bursts:
        end = max(b.cycle for b, o in zip(beats, source.origin) if o["round"] == at - 1)
        begin = min(b.cycle for b, o in zip(beats, source.origin) if o["round"] == at)
        shift = begin - end - 4
        beats = [stim.Beat(b.cycle - shift, b.tdata, b.tuser, b.tlast) if o["round"] >= at
                 else b for b, o in zip(beats, source.origin)]
    return beats


def status_backlog(outcome):
    return [(entry[2] >> 16) & 0x1F for entry in outcome.reads(bx.REG_STATUS)]


# =============================================================================
# 1 Sum-product, layered and flooding
# =============================================================================

SUM_PRODUCT = {"layered": ALPHA | ALGO_SP, "flooding": ALPHA | ALGO_SP | te.ALGO_FLOODING}
SP_ROUNDS = 24


@functools.lru_cache(maxsize=None)
def plan_sum_product(schedule):
    img = te.make_image("gross", 12, 6, 0.30, [(bx.REG_CFG_ALGO, SUM_PRODUCT[schedule])])
    source = te.stream("gross", SP_ROUNDS, stim.SEEDS["nominal"], 0.30)
    script = te.Script().start(img)
    script.finish()
    return [te.Plan(f"modes_sp_{schedule}", script, source.beats)]


@pytest.mark.parametrize("schedule", list(SUM_PRODUCT))
def test_sum_product(sims, schedule):
    (plan,) = plan_sum_product(schedule)
    outcome = sims.run(plan, latency_limit=BOUND)
    register = check_latency_register(outcome)
    heads = headers(outcome)
    if len(heads) < 4:
        outcome.fail(f"only {len(heads)} records for {SP_ROUNDS} rounds")
    if heads and all(h["iter_x"] <= 1 and h["iter_z"] <= 1 for h in heads):
        outcome.fail("no window ran more than one iteration, the check rule was not "
                     "exercised")
    check_gf2(outcome, expect_some=True)
    check(outcome, dict(largest_latency=largest_latency(outcome), latency_max=register))


# =============================================================================
# 2 Restarts with decimation
# =============================================================================

RESTARTS = dict(sigma=0.33, rounds=24, restarts=3, osc=2)


@functools.lru_cache(maxsize=None)
def plan_restarts():
    r = RESTARTS
    extra = [(bx.REG_CFG_ITER, iter_config(24, r["restarts"], r["osc"]))]
    img = te.make_image("gross", 12, 6, r["sigma"], extra)
    source = te.stream("gross", r["rounds"], stim.SEEDS["stats"], r["sigma"])
    script = te.Script().start(img)
    script.finish()
    return [te.Plan("modes_restarts", script, source.beats)]


def test_restarts(sims):
    (plan,) = plan_restarts()
    outcome = sims.run(plan, latency_limit=BOUND)
    register = check_latency_register(outcome)
    heads = headers(outcome)
    if len(heads) < 4:
        outcome.fail(f"only {len(heads)} records for {RESTARTS['rounds']} rounds")
    for name in ("x", "z"):
        restarted = [h for h in heads if h[f"restart_{name}"]]
        if not restarted:
            outcome.fail(f"no window restarted type {name.upper()}")
        if any(h[f"restart_{name}"] > RESTARTS["restarts"] for h in heads):
            outcome.fail(f"a window made more than {RESTARTS['restarts']} restarts")
        if not any(h[f"unconv_{name}"] for h in heads):
            outcome.fail(f"every window converged type {name.upper()}, the sigma no "
                         f"longer reaches the restarts")
    if not any(h[f"restart_{name}"] == RESTARTS["restarts"] for h in heads for name in "xz"):
        outcome.fail(f"no window made all {RESTARTS['restarts']} restarts, the limit was "
                     f"not reached")

    # the model ended some run on oscillation, so the short window was used
    ended = [run["end"] for model in outcome.models for view in model.windows
             for t in view.types for run in t["result"].runs]
    if "oscillation" not in ended:
        outcome.fail(f"no run of the model ended on oscillation: {sorted(set(ended))}")
    check_gf2(outcome, expect_some=False)
    check(outcome, dict(largest_latency=largest_latency(outcome), latency_max=register))


# =============================================================================
# 3 Two equal-weight degenerate errors
# =============================================================================

# X errors on half of the support of Z stabilizer 0 in round 3 and Z errors
# on half of X stabilizer 0 in round 9. The six data samples of the support
# sit at 0.5, so both halves are equally likely, and BP is stuck between them.
# Window 0 holds the X pair in a committed round, and the final window of the
# drain (rounds 6 to 11) the Z pair. Seed 1 runs the rounds again after a
# flush, after a reset, and after a reset with restarts off, and further
# seeds of the initial state run them once.
DEGENERATE = dict(rounds=12, events=((0, 0, 3), (1, 0, 9)), seeds=(2, 3))
DEGENERATE_ITER = iter_config(24, 3, 4)
PLAIN_ITER = iter_config(24, 0, 4)
HALF = 2048
ONE = 4096
REPEATS = [(0, 0), (0, 1), (1, 0)]
PLAIN = (2, 0)


def degenerate_pair(ptype, row):
    """Support, first half and second half of stabilizer row of the other type."""
    code = te.code_of("gross")
    other = code.h(1 - ptype)
    support = np.flatnonzero(other[row])
    first = np.zeros(code.n, dtype=np.uint8)
    first[support[:len(support) // 2]] = 1
    return support, first, first ^ other[row]


@functools.lru_cache(maxsize=None)
def degenerate_beats():
    code = te.code_of("gross")
    rounds = DEGENERATE["rounds"]
    source = te.stream("gross", rounds, stim.SEEDS["small"], sigma=0.0)
    beats = list(source.beats)
    for ptype, row, at in DEGENERATE["events"]:
        support, first, _ = degenerate_pair(ptype, row)
        syndrome = (code.h(ptype).astype(np.int64) @ first) & 1
        beats = te.patch_samples(beats, source.origin, ptype, {at},
                                 {int(q): HALF for q in support})
        beats = te.patch_samples(beats, source.origin, ptype, set(range(at, rounds)),
                                 {code.n + int(j): ONE for j in np.flatnonzero(syndrome)})
    return beats


def degenerate_images():
    restarting = te.make_image("gross", 12, 6, 0.30, [(bx.REG_CFG_ITER, DEGENERATE_ITER)])
    plain = te.make_image("gross", 12, 6, 0.30, [(bx.REG_CFG_ITER, PLAIN_ITER)])
    return restarting, plain


def degenerate_drain(script, offset, length):
    """Drain well after window 0 started, so it is an ordinary window."""
    script.until(offset + length + 200).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
    return script.poll(bx.REG_CTRL, CTRL_DRAIN, 0)


@functools.lru_cache(maxsize=None)
def plan_degenerate_pair():
    beats = degenerate_beats()
    length = beats[-1].cycle
    spacing = length + 10000
    offsets = [0, spacing, 2 * spacing, 3 * spacing]
    restarting, plain = degenerate_images()
    script = te.Script().start(restarting)
    degenerate_drain(script, offsets[0], length)

    # flush, then the same rounds as a new stream
    script.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH).wait(16)
    script.until(offsets[1] - 200).reg(bx.REG_CTRL, CTRL_ENABLE)
    degenerate_drain(script, offsets[1], length)

    # reset, the tables again, the same rounds
    script.reset(5).load(restarting)
    script.until(offsets[2] - 200).reg(bx.REG_CTRL, CTRL_ENABLE)
    degenerate_drain(script, offsets[2], length)

    # reset, restarts off
    script.reset(5).load(plain)
    script.until(offsets[3] - 200).reg(bx.REG_CTRL, CTRL_ENABLE)
    degenerate_drain(script, offsets[3], length)
    script.finish(drain=False, settle=64)
    stream_beats = [b for offset in offsets for b in te.shifted(beats, offset)]
    return [te.Plan("modes_degenerate_seed1", script, stream_beats, extra=dict(ram_seed=1))]


@functools.lru_cache(maxsize=None)
def plan_degenerate_seed(seed):
    beats = degenerate_beats()
    restarting, _ = degenerate_images()
    script = te.Script().start(restarting)
    degenerate_drain(script, 0, beats[-1].cycle)
    script.finish(drain=False, settle=64)
    return [te.Plan(f"modes_degenerate_seed{seed}", script, beats,
                    extra=dict(ram_seed=seed))] + plan_degenerate_pair()


def degenerate_facts():
    """The pair of each event over GF(2), and the model's view of it."""
    code = te.code_of("gross")
    facts = []
    for ptype, row, at in DEGENERATE["events"]:
        support, first, second = degenerate_pair(ptype, row)
        h = GF2(code.h(ptype))
        assert first.sum() == second.sum() == len(support) // 2
        assert np.array_equal(h @ GF2(first), h @ GF2(second))
        # the two differ by a stabilizer, and only they solve the syndrome
        # inside the support
        other = code.h(1 - ptype)
        assert np.linalg.matrix_rank(GF2(np.vstack([other, first ^ second]))) \
            == np.linalg.matrix_rank(GF2(other))
        assert GF2(code.h(ptype)[:, support]).null_space().shape[0] == 1
        masks = code.masks(ptype)
        assert not np.any(np.asarray(GF2(masks) @ GF2(first ^ second)))
        logical = np.asarray(GF2(masks) @ GF2(first), dtype=np.uint8)
        facts.append(dict(ptype=ptype, round=at, first=first, second=second,
                          logical=logical))
    return facts


def record_fields(beats, ptype):
    code = te.code_of("gross")
    nx = -(-code.n // 64)
    net = te.unpack(beats[2 + ptype * nx:2 + (ptype + 1) * nx], code.n)
    at = 2 + 2 * nx + -(-code.m(0) // 64) + -(-code.m(1) // 64) + ptype
    logical = te.unpack([beats[at]], code.masks(ptype).shape[0])
    return net, logical


_OUTCOMES = {}


def run_once(sims, plan):
    """Outcome of a plan, compared once even when two tests use it."""
    if plan.name not in _OUTCOMES:
        _OUTCOMES[plan.name] = sims.run(plan, latency_limit=BOUND)
    return _OUTCOMES[plan.name]


def streams_of(outcome):
    """Record beat lists keyed by (segment, stream)."""
    streams = {}
    for segment, _, record, view, _ in outcome.matched:
        streams.setdefault((segment, view.stream), []).append(record.beats)
    return streams


def test_degenerate_pair(sims):
    (plan,) = plan_degenerate_pair()
    outcome = run_once(sims, plan)
    facts = degenerate_facts()
    streams = streams_of(outcome)
    if sorted(streams) != REPEATS + [PLAIN]:
        outcome.fail(f"records of streams {sorted(streams)}, expected {REPEATS + [PLAIN]}")
    check_gf2(outcome, expect_some=True)

    # one answer after a flush and after a reset
    reference = streams.get(REPEATS[0])
    for key in REPEATS[1:]:
        if streams.get(key) != reference:
            outcome.fail(f"records of segment {key[0]} stream {key[1]} differ from those "
                         f"of the first stream")

    # the restarted windows pick one of the pair; without restarts BP is stuck
    plain = streams.get(PLAIN)
    if reference and plain and len(reference) == len(plain) == 2:
        for fact in facts:
            p = fact["ptype"]
            name = "xz"[p]
            number = 0 if fact["round"] < 6 else 1
            h = te.header(reference[number])
            net, logical = record_fields(reference[number], p)
            if not (h[f"conv_{name}"] and 1 <= h[f"restart_{name}"] <= 3):
                outcome.fail(f"window {number} type {name.upper()} with restarts: "
                             f"{te.header_text(reference[number])}, expected converged "
                             f"after a restart")
            if not (np.array_equal(net, fact["first"])
                    or np.array_equal(net, fact["second"])):
                outcome.fail(f"window {number} type {name.upper()} committed "
                             f"{np.flatnonzero(net).tolist()}, neither half "
                             f"{np.flatnonzero(fact['first']).tolist()} nor "
                             f"{np.flatnonzero(fact['second']).tolist()}")
            if not np.array_equal(logical, fact["logical"]):
                outcome.fail(f"window {number} type {name.upper()} logical flips "
                             f"{logical.tolist()}, expected {fact['logical'].tolist()}")
            h = te.header(plain[number])
            if h[f"conv_{name}"] or h[f"iter_{name}"] != 24 or h[f"restart_{name}"]:
                outcome.fail(f"window {number} type {name.upper()} without restarts: "
                             f"{te.header_text(plain[number])}, expected 24 iterations "
                             f"unconverged")
    else:
        outcome.fail("expected two records with and two without restarts")

    # the model agrees that the plain run is stuck: its count never falls
    if len(outcome.models) == 3:
        for fact in facts:
            number = 0 if fact["round"] < 6 else 1
            views = [v for v in outcome.models[2].windows if v.number == number]
            if not views:
                outcome.fail(f"model made no window {number} without restarts")
                continue
            result = views[0].types[fact["ptype"]]["result"]
            counts = result.counts
            if result.converged or not counts or min(counts) != counts[0]:
                outcome.fail(f"model window {number} type {'XZ'[fact['ptype']]} is not "
                             f"stuck: counts {counts}")
    else:
        outcome.fail(f"{len(outcome.models)} reset segments, expected 3")
    register = check_latency_register(outcome)
    check(outcome, dict(largest_latency=largest_latency(outcome), latency_max=register))


@pytest.mark.parametrize("seed", DEGENERATE["seeds"])
def test_degenerate_seed(sims, seed):
    plan, reference_plan = plan_degenerate_seed(seed)
    outcome = run_once(sims, plan)
    reference = streams_of(run_once(sims, reference_plan)).get(REPEATS[0])
    seen = streams_of(outcome).get(REPEATS[0])
    if not reference:
        outcome.fail(f"no records of the first stream of {reference_plan.name}")
    elif seen != reference:
        outcome.fail(f"records from initial state {seed} differ from those of "
                     f"{reference_plan.name}")
    check_gf2(outcome, expect_some=True)
    register = check_latency_register(outcome)
    check(outcome, dict(largest_latency=largest_latency(outcome), latency_max=register))


# =============================================================================
# 4 Latency governor
# =============================================================================

# Rounds every 384 cycles, the rate of the default round-token refill, at a
# sigma where no window converges: a window arrives every 2,304 cycles and a
# full-cap window takes about 3,500, so the backlog rises.
GOVERNOR = dict(sigma=0.36, rounds=48, long_rounds=240, period=384)


def governor_plan(name, rounds):
    g = GOVERNOR
    img = te.make_image("gross", 12, 6, g["sigma"])
    source = te.stream("gross", rounds, stim.SEEDS["stats"], g["sigma"],
                       round_period=g["period"])
    script = te.Script().start(img)
    for r in range(12, rounds, 3):
        script.until(START + r * g["period"] + 200).peek(bx.REG_STATUS)
    script.finish()
    return [te.Plan(name, script, source.beats)]


@functools.lru_cache(maxsize=None)
def plan_governor_rate():
    return governor_plan("modes_governor_rate", GOVERNOR["rounds"])


def test_governor_rate(sims):
    (plan,) = plan_governor_rate()
    check_governor(sims.run(plan, latency_limit=BOUND))


@functools.lru_cache(maxsize=None)
def plan_governor_rate_long():
    return governor_plan("modes_governor_rate_long", GOVERNOR["long_rounds"])


@pytest.mark.skipif(not LONG, reason="governor over 240 rounds, set TOL_LONG=1")
def test_governor_rate_long(sims):
    (plan,) = plan_governor_rate_long()
    check_governor(sims.run(plan, latency_limit=BOUND))


def check_governor(outcome):
    register = check_latency_register(outcome)
    heads = headers(outcome)
    if outcome.log.done and counter(outcome, "OVERFLOW"):
        outcome.fail(f"{counter(outcome, 'OVERFLOW')} rounds overflowed the ring")
    if outcome.models and outcome.models[-1].counter_values["OVERFLOW"]:
        outcome.fail("the model counted OVERFLOW")
    limited = [h for h in heads if h["budget_x"] or h["budget_z"]]
    if not limited:
        outcome.fail("no window was budget-limited")
    if heads and min(min(h["iter_x"], h["iter_z"]) for h in heads) >= 24:
        outcome.fail("every window ran to the cap, the budget never shrank")
    backlog = max(status_backlog(outcome), default=0)
    te.note(f"{outcome.name}: largest BACKLOG read {backlog}, {len(limited)} of "
            f"{len(heads)} records budget-limited, iterations "
            f"{[max(h['iter_x'], h['iter_z']) for h in heads]}")
    if backlog < 6:
        outcome.fail(f"largest BACKLOG read {backlog}, the rounds did not queue")
    check_gf2(outcome, expect_some=False)
    check(outcome, dict(largest_latency=largest_latency(outcome), latency_max=register,
                       backlog=backlog))


# Window 0 (rounds 0 to 11) does not converge and restarts after short
# oscillation windows. Round 12 follows
# round 11 at once with its tag six ahead, so six erased rounds complete
# window 1 a few cycles after window 0's last round. Window 1 then waits
# behind window 0 with nearly the same deadline.
QUEUED = dict(sigma=0.36, rounds=24, burst=12, skip=6, osc=3)


@functools.lru_cache(maxsize=None)
def plan_governor_queued():
    q = QUEUED
    img = te.make_image("gross", 12, 6, q["sigma"],
                        [(bx.REG_CFG_ITER, iter_config(24, 3, q["osc"]))])
    source = te.stream("gross", q["rounds"], stim.SEEDS["timing"], q["sigma"],
                       faults=(F("tag_jump", q["burst"], value=q["skip"]),))
    beats = burst_after(source, [q["burst"]])
    script = te.Script().start(img)
    script.finish()
    return [te.Plan("modes_governor_queued", script, beats)]


def test_governor_queued(sims):
    (plan,) = plan_governor_queued()
    q = QUEUED
    outcome = sims.run(plan, latency_limit=BOUND)
    register = check_latency_register(outcome)
    if outcome.models and outcome.models[0].all_streams:
        rounds = outcome.models[0].all_streams[0].rounds
        last = q["burst"] - 1
        erased = rounds[q["burst"]:q["burst"] + q["skip"]]
        if not all(r.erased for r in erased):
            outcome.fail(f"rounds {q['burst']} to {q['burst'] + q['skip'] - 1} are not "
                         f"all erased in the model")
        gap = rounds[q["burst"] + q["skip"] - 1].stamp - rounds[last].stamp
        te.note(f"{outcome.name}: the queued window was stamped {gap} cycles after "
                f"the running one")
        if not 0 <= gap < ZERO:
            outcome.fail(f"the queued window was stamped {gap} cycles after the running "
                         f"one, so its deadline does not limit the running window")
    heads = {h["window"]: h for h in headers(outcome)}
    running = (q["burst"] - 12) // 6
    queued = running + 1
    if running not in heads or queued not in heads:
        outcome.fail(f"windows {running} and {queued} missing from the records: "
                     f"{sorted(heads)}")
    else:
        h = heads[running]
        if not (h["budget_x"] or h["budget_z"]):
            outcome.fail(f"window {running} was not budget-limited: {h}")
        if not (h["restart_x"] or h["restart_z"]):
            outcome.fail(f"window {running} made no restart: {h}")
        if heads[queued]["erased"] != q["skip"]:
            outcome.fail(f"window {queued} shows {heads[queued]['erased']} erased rounds, "
                         f"expected {q['skip']}")
    if outcome.log.done and counter(outcome, "MISSING") != q["skip"]:
        outcome.fail(f"MISSING reads {counter(outcome, 'MISSING')}, expected {q['skip']}")
    check_gf2(outcome, expect_some=False)
    check(outcome, dict(largest_latency=largest_latency(outcome), latency_max=register))


# =============================================================================
# 5 Worst-case latency
# =============================================================================

# Nothing converges, every run goes to the cap and restarts are always wanted,
# so every window is stopped by the budget. Two corrupt tags, a burst of six
# missing rounds right after a window's last round, and a drain with the
# windows queued. Six is the largest jump that the round-token bucket lets
# through right after a round has taken its own token. The bound holds with
# the output ready (interface section 12), so the backpressure run is
# compared and measured but not held to it.
#
# The burst comes a few cycles after the running window's last round closed,
# before the next window can have loaded, so the ring still holds the rounds
# that the previous window committed. Those 18 rounds and the 6 erased ones
# fill the 24 slots, and the round opened by the burst overflows (interface
# section 4.6). ``overflow`` names that round in design numbering.
WORST = dict(sigma=0.40, rounds=30, bursts=(18,), skip=6, overflow=(24,),
             faults=(F("corrupt_tag", 8, beat=10, bit=0),
                     F("corrupt_tag", 15, beat=40, bit=13)))
WORST_LONG = dict(sigma=0.40, rounds=96, bursts=(18, 48, 78), skip=6, overflow=(24, 60, 96),
                  faults=(F("corrupt_tag", 8, beat=10, bit=0),
                          F("corrupt_tag", 15, beat=40, bit=13),
                          F("corrupt_tag", 40, beat=53, bit=1),
                          F("corrupt_tag", 62, beat=0, bit=15)))
WORST_BP = (0, 50)


def worst_plan(name, w, bp):
    img = te.make_image("gross", 12, 6, w["sigma"], [(bx.REG_CFG_ITER, iter_config(24, 15))])
    jumps = tuple(F("tag_jump", at, value=w["skip"]) for at in w["bursts"])
    source = te.stream("gross", w["rounds"], stim.SEEDS["faults"], w["sigma"],
                       faults=w["faults"] + jumps)
    beats = burst_after(source, w["bursts"])
    script = te.Script().start(img)
    script.drain(beats[-1].cycle + 8)
    script.poll(bx.REG_CTRL, CTRL_DRAIN, 0)
    script.finish(drain=False, settle=64)
    return [te.Plan(name, script, beats, bp=bp)]


@functools.lru_cache(maxsize=None)
def plan_worst_case(bp):
    return worst_plan(f"modes_worst_bp{bp}", WORST, bp)


def check_overflow_rule(outcome, overflowed):
    """Every named overflow is allowed by the ring rule of section 4.6.

    Rounds committed by window j are freed once window j + 1 has loaded,
    which is certain only from its first record beat on. A round created in
    cycle c may overflow only when the rounds from the first round of the
    oldest window j whose successor may not have loaded by c fill the ring.
    """
    if not outcome.models or not outcome.models[0].all_streams:
        return
    model = outcome.models[0]
    rounds = model.all_streams[0].rounds
    first_beat = {view.number: record.first
                  for _, _, record, view, _ in outcome.matched if view.stream == 0}
    for number in overflowed:
        created = rounds[number - 1].stamp
        oldest = min((v for v in model.windows if v.stream == 0
                      and first_beat.get(v.number + 1, created + 1) > created),
                     key=lambda v: v.number, default=None)
        held = number - oldest.first if oldest is not None else 0
        if held < te.RING_ROUNDS:
            outcome.fail(f"round {number} overflowed in cycle {created} with at most "
                         f"{held} rounds held")


def check_worst(outcome, w, bp):
    register = check_latency_register(outcome, BOUND if bp == 0 else None)
    heads = headers(outcome)
    if any(h["conv_x"] or h["conv_z"] for h in heads):
        outcome.fail("a window converged, the run is no longer the worst case")
    if not any(h["budget_x"] or h["budget_z"] for h in heads):
        outcome.fail("no window was budget-limited")
    if not any(h["restart_x"] or h["restart_z"] for h in heads):
        outcome.fail("no window restarted, so no restart drain was timed")
    if not any(h["final"] for h in heads):
        outcome.fail("no final window of the drain")
    if outcome.log.done:
        if not counter(outcome, "CORRUPT_TAG"):
            outcome.fail("no beat was counted CORRUPT_TAG")
        if counter(outcome, "MISSING") != w["skip"] * len(w["bursts"]):
            outcome.fail(f"MISSING reads {counter(outcome, 'MISSING')}, expected "
                         f"{w['skip'] * len(w['bursts'])}")
        if counter(outcome, "OVERFLOW") != len(w["overflow"]):
            outcome.fail(f"OVERFLOW reads {counter(outcome, 'OVERFLOW')}, expected "
                         f"{len(w['overflow'])} for rounds {list(w['overflow'])}")
    check_overflow_rule(outcome, w["overflow"])
    largest = largest_latency(outcome)
    te.note(f"{outcome.name}: largest latency {largest} cycles, LATENCY_MAX {register}"
            + (" against the bound of 4,608" if bp == 0 else
               f" with {bp}% output backpressure, not bounded by the specification"))
    check_gf2(outcome, expect_some=False)
    check(outcome, dict(largest_latency=largest, latency_max=register))


@pytest.mark.parametrize("bp", WORST_BP)
def test_worst_case(sims, bp):
    (plan,) = plan_worst_case(bp)
    outcome = sims.run(plan, latency_limit=BOUND if bp == 0 else None,
                       overflow=lambda segment, stream, number: number in WORST["overflow"])
    check_worst(outcome, WORST, bp)


@functools.lru_cache(maxsize=None)
def plan_worst_case_long():
    return worst_plan("modes_worst_long", WORST_LONG, 0)


@pytest.mark.skipif(not LONG, reason="worst case over 96 rounds, set TOL_LONG=1")
def test_worst_case_long(sims):
    (plan,) = plan_worst_case_long()
    outcome = sims.run(plan, latency_limit=BOUND,
                       overflow=lambda segment, stream, number: number in WORST_LONG["overflow"])
    check_worst(outcome, WORST_LONG, 0)
