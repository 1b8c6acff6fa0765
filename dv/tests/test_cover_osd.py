# =============================================================================
# test_cover_osd.py : top-level run with post-processing skipped for budget
# =============================================================================
"""A run of tol_top on tb_top in which every window is due post-processing
and none has room for it, replayed on the block model.
"""

import functools
import sys

import pytest

import topenv as te
from tolmodel import bitexact as bx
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


# =============================================================================
# Post-processing skipped for budget
# =============================================================================
# CFG_COST.ITER is 8,000 and no write phase has been measured, so P is
# 8,044 and L_osd = I + P + S + C_osd is 16,551 cycles, more than the whole
# latency bound of 13,800. Neither the first iteration nor OSD fits, so every
# window commits its priors, and each unconverged type is budget-limited
# with no OSD bit set.
SKIP_ITER = 8000
SKIP_BOUND = 13800
SKIP_REGISTERS = [(bx.REG_CFG_ALGO, (12 << 4) | te.ALGO_OSD),
                  (bx.REG_CFG_COST, SKIP_ITER | (256 << 16)),
                  (bx.REG_CFG_LATENCY, SKIP_BOUND),
                  (bx.REG_CFG_BUDGET, 160 << 16)]


@functools.lru_cache(maxsize=None)
def plan_osd_budget_skip():
    img = te.make_image("gross", 12, 6, 0.30, SKIP_REGISTERS)
    source = te.stream("gross", 18, stim.SEEDS["nominal"], 0.30)
    script = te.Script().start(img)
    script.finish()
    return te.Plan("cover_osd_budget_skip", script, source.beats)


def test_osd_budget_skip(sims):
    outcome = sims.run(plan_osd_budget_skip(), latency_limit=SKIP_BOUND)
    heads = [te.header(record.beats) for _, _, record, _, _ in outcome.matched]
    if len(heads) < 2:
        outcome.fail(f"only {len(heads)} records")
    skipped = 0
    for h in heads:
        for p, name in enumerate("xz"):
            if h[f"iter_{name}"]:
                outcome.fail(f"window {h['window']}: {h[f'iter_{name}']} iterations of "
                             f"type {name.upper()}, none fits the bound")
            if te.osd_ran(h, p):
                outcome.fail(f"window {h['window']}: OSD ran for type {name.upper()}, "
                             f"L_osd does not fit the bound")
            if not h[f"conv_{name}"]:
                skipped += 1
                if not h[f"budget_{name}"]:
                    outcome.fail(f"window {h['window']}: type {name.upper()} unconverged "
                                 f"without OSD and not budget-limited")
    if not skipped:
        outcome.fail("no window type was unconverged, so OSD was never due")
    te.save_summary(outcome)
    assert not outcome.failures, outcome.report()
