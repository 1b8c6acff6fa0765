# =============================================================================
# test_cover_top.py : top-level runs for rare output and ring cases
# =============================================================================
"""Runs of tol_top on tb_top that reach output and ring cases the other
top-level runs leave to chance, each replayed on the block model.
"""

import functools
import sys

import pytest

import topenv as te
from tolmodel import stim


# =============================================================================
# Fixtures and helpers
# =============================================================================
@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected tests."""
    binary = te.build_top()
    plans = te.selected_plans(request, sys.modules[__name__])
    batch = te.Batch(binary, plans)
    yield batch
    batch.close()


def check(outcome):
    te.save_summary(outcome)
    assert not outcome.failures, outcome.report()


# =============================================================================
# Output backpressure over whole records
# =============================================================================
# With tready high in 2 % of the cycles, a record of 16 beats has every beat
# wait at least one cycle with a probability of 0.98^16 = 0.72.
@functools.lru_cache(maxsize=None)
def plan_record_backpressure():
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 30, stim.SEEDS["stats"], 0.30)
    script = te.Script().start(img)
    script.finish()
    return te.Plan("cover_record_backpressure", script, source.beats, bp=98)


def test_record_backpressure(sims):
    outcome = sims.run(plan_record_backpressure())
    if len(outcome.matched) < 4:
        outcome.fail(f"only {len(outcome.matched)} records")
    check(outcome)


# =============================================================================
# Missing round at the end of the ring
# =============================================================================
# The window ring holds 24 rounds, so round 23 of a stream is in its last
# slot. With round 23 missing, the beats of round 24 open a round in slot 0
# and the erased round they imply lies across the wrap of the ring.
@functools.lru_cache(maxsize=None)
def plan_missing_round_at_wrap():
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 30, stim.SEEDS["faults"], 0.30,
                       faults=(stim.Fault("missing", 23),))
    script = te.Script().start(img)
    script.finish()
    return te.Plan("cover_missing_round_at_wrap", script, source.beats)


def test_missing_round_at_wrap(sims):
    outcome = sims.run(plan_missing_round_at_wrap(), latency_limit=te.BOUND)
    if outcome.models and not outcome.models[-1].counter_values["MISSING"]:
        outcome.fail("stimulus did not reach MISSING in the model")
    check(outcome)
