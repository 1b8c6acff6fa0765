# =============================================================================
# test_cover_top.py : top-level runs for rare output and drain cases
# =============================================================================
"""Runs of tol_top on tb_top that reach output and drain cases the other
top-level runs leave to chance, each replayed on the block model.
"""

import functools
import sys

import pytest

import topenv as te
from topenv import PERIOD, START
from tolmodel import bitexact as bx
from tolmodel import stim


# =============================================================================
# Fixtures and helpers
# =============================================================================
@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected tests."""
    binary = te.build_top()
    module = sys.modules[__name__]
    plans = []
    for item in request.session.items:
        if item.module is not module:
            continue
        planner = getattr(module, "plan_" + item.originalname[len("test_"):], None)
        if planner is not None:
            plans.append(planner())
    batch = te.Batch(binary, plans)
    yield batch
    batch.close()


def check(outcome):
    te.save_summary(outcome)
    assert not outcome.failures, outcome.report()


def headers(outcome):
    return [te.header(record.beats) for _, _, record, _, _ in outcome.matched]


# =============================================================================
# Output backpressure over whole records
# =============================================================================
# With tready high in 2 % of the cycles, a record of 16 beats has every beat
# wait at least one cycle with a probability of 0.98^16 = 0.72.
@functools.lru_cache(maxsize=None)
def plan_record_backpressure():
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 24, stim.SEEDS["stats"], 0.30)
    script = te.Script().start(img)
    script.finish()
    return te.Plan("cover_record_backpressure", script, source.beats, bp=98)


def test_record_backpressure(sims):
    outcome = sims.run(plan_record_backpressure())
    if len(outcome.matched) < 4:
        outcome.fail(f"only {len(outcome.matched)} records")
    check(outcome)


# =============================================================================
# Drain at W 12, C 1 with a backlog
# =============================================================================
# At W 12, C 1 a window commits one round, so closed rounds wait behind the
# window in decode. The drain is requested in mid-stream, while STATUS.BACKLOG
# is read nonzero, and the stream goes on behind the drain point.
DRAIN_ROUND = 20


@functools.lru_cache(maxsize=None)
def plan_drain_with_backlog_midstream():
    rounds = 30
    img = te.make_image("gross", 12, 1, 0.30)
    source = te.stream("gross", rounds, stim.SEEDS["timing"], 0.30)
    script = te.Script().start(img)
    for r in range(14, DRAIN_ROUND):
        script.until(START + r * PERIOD + 400).peek(bx.REG_STATUS)
    script.until(START + DRAIN_ROUND * PERIOD + 392).peek(bx.REG_STATUS)
    script.drain(START + DRAIN_ROUND * PERIOD + 400)
    script.poll(bx.REG_CTRL, te.CTRL_DRAIN, 0)
    script.finish(settle=64)
    return te.Plan("cover_drain_backlog_midstream", script, source.beats,
                   extra=dict(rounds=rounds))


def test_drain_with_backlog_midstream(sims):
    plan = plan_drain_with_backlog_midstream()
    rounds = plan.extra["rounds"]
    outcome = sims.run(plan)

    # the drain met a backlog
    drain = [w[0] for w in outcome.log.reg_writes
             if w[1] == bx.REG_CTRL and w[2] & te.CTRL_DRAIN][0]
    before = [entry for entry in outcome.reads(bx.REG_STATUS) if entry[0] < drain]
    backlog = (before[-1][2] >> 16) & 0x1F if before else 0
    te.note(f"{outcome.name}: BACKLOG {backlog} read just before the drain")
    if backlog == 0:
        outcome.fail("BACKLOG read 0 just before the drain, the stimulus misses the case")

    # every round committed once, two drains, each with one final window
    tags = []
    for h in headers(outcome):
        tags += [(h["tag"] + t) & 0xFFFF for t in range(h["commit"])]
    if sorted(tags) != list(range(rounds)):
        outcome.fail(f"committed tags {sorted(tags)} are not rounds 0..{rounds - 1} once each")
    finals = [h for h in headers(outcome) if h["final"]]
    if len(finals) != 2 or any(h["commit"] != h["length"] or h["length"] > 12 for h in finals):
        outcome.fail(f"final windows {finals}")
    if outcome.last_read(bx.REG_CTRL) & te.CTRL_DRAIN:
        outcome.fail("the last drain never completed")
    check(outcome)

