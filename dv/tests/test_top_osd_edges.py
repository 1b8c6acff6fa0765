# =============================================================================
# test_top_osd_edges.py : tol_top post-processing at readout-source edges
# =============================================================================
"""Top-level OSD runs whose best state is still in a posterior copy.

The helpers, image and checks of ``test_top_osd`` are reused, so every
record is compared with the bit-exact block model and every corrected
window type is checked over GF(2) against its committed detectors.
"""

import functools
import os
import sys

import pytest

import test_top_osd as top
import topenv as te
from tolmodel import bitexact as bx
from tolmodel import image
from tolmodel import stim


@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected tests."""
    binary = te.build_top_shared(top.BUILD)
    plans = [plan for group in te.selected_plans(request, sys.modules[__name__], top.LONG)
             for plan in group]
    batch = te.RestartBatch(binary, plans, jobs=int(os.environ.get("TOL_SIM_JOBS", "2")))
    yield batch
    batch.close()


# =============================================================================
# Short runs
# =============================================================================
# With two iterations no later iteration of the same parity overwrites the
# best state, so it is still in its posterior copy when the sweep starts,
# and after OSD the readout must take the best bit that OSD corrected.

SHORT = dict(sigma=0.26, rounds=48, cap=2)


@functools.lru_cache(maxsize=None)
def plan_short_runs():
    extra = [(bx.REG_CFG_ITER, top.iter_config(SHORT["cap"])),
             (bx.REG_CFG_ALGO, top.ALGO_OSD)]
    img = te.make_image("gross", 12, 6, SHORT["sigma"], extra)
    source = te.stream("gross", SHORT["rounds"], stim.SEEDS["stats"], SHORT["sigma"])
    script = top.osd_start(te.Script(), img)
    top.osd_finish(script)
    return [te.Plan("osd_short_runs", script, source.beats)]


def test_short_runs(sims):
    (plan,) = plan_short_runs()
    outcome = sims.run(plan, latency_limit=te.BOUND)
    top.check_osd(outcome, "gross")
    flipped = [(view.number, p) for view, p, result in top.osd_results(outcome)
               if result.osd.corrected and result.osd.flips]
    te.note(f"{outcome.name}: {len(flipped)} OSD runs corrected with flips")
    if not flipped:
        outcome.fail("no OSD run corrected a window with flips")
    top.check(outcome)


# =============================================================================
# Column table read back
# =============================================================================

COLUMN_READS = 16


@functools.lru_cache(maxsize=None)
def plan_column_readback():
    img = te.make_image("gross", 12, 6, 0.30, [(bx.REG_CFG_ALGO, top.ALGO_OSD)])
    script = top.osd_start(te.Script(), img)
    for ptype, table in enumerate(img.tables):
        last = len(image.column_words(table)) - 1
        for word in (0, 1, last // 2, last):
            for copy in (0, 1):
                script.table_read(image.table_address(ptype, image.TAB_COL, word, copy=copy))
    script.finish()
    beats = te.stream("gross", 1, stim.SEEDS["small"]).beats[:6]
    return [te.Plan("osd_column_readback", script, beats)]


def test_column_readback(sims):
    """Column words of both types and copies, read through the table port."""
    (plan,) = plan_column_readback()
    outcome = sims.run(plan, latency_limit=te.BOUND)
    reads = [read for read in outcome.log.table_reads
             if (read["addr"] >> image.TAB_SEL_LSB) & 7 == image.TAB_COL]
    if len(reads) != COLUMN_READS:
        outcome.fail(f"{len(reads)} column table reads answered, {COLUMN_READS} issued")
    top.check(outcome)
