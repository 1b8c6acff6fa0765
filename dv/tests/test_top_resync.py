# =============================================================================
# test_top_resync.py : tol_top resynchronization after refused attempts
# =============================================================================
"""A counter restart whose resynchronization the round-token bucket refuses.

The bucket starts with eight tokens and no refill, so the eight rounds before
the restart empty it. The candidate reaches CONFIRM on round 9 and again on
round 10 with no tokens, and the refill is turned on before round 11, which
resynchronizes. Rounds 8 to 10 must then be erased rounds, so round 11 keeps
its number. The run is replayed on the block model like every tol_top test.

A second run writes CONFIRM 0, which acts as CONFIRM 1. The restart at round
8 meets an empty bucket, so each attempt needs one token and is refused until
the refill, and a jump of the tags at round 16, with tokens, resynchronizes on
its first confirmed round with no erased round.
"""

import functools

import pytest

import topenv as te
from topenv import BOUND
from tolmodel import bitexact as bx
from tolmodel import stim

F = stim.Fault

ROUNDS = 24
TAG_START = 1000
RESTART = 8
REFILL = 11
CONFIRM = 2
BURST = 8
INGEST = 8 | (CONFIRM << 4) | (256 << 8)
INGEST_CONFIRM_ZERO = 8 | (0 << 4) | (256 << 8)
JUMP = 16
JUMP_BY = 100


@pytest.fixture(scope="module")
def sims():
    batch = te.Batch(te.build_top(), [plan_refused_resync(), plan_confirm_zero()])
    yield batch
    batch.close()


@functools.lru_cache(maxsize=None)
def plan_refused_resync():
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", ROUNDS, stim.SEEDS["faults"], 0.30,
                       faults=(F("tag_restart", RESTART),), tag_start=TAG_START)
    refill = max(beat.cycle for beat, origin in zip(source.beats, source.origin)
                 if origin["round"] == REFILL - 1) + 64
    script = te.Script().load(img)
    script.reg(bx.REG_CFG_INGEST, INGEST)
    script.reg(bx.REG_CFG_RATE, BURST << 16)
    script.reg(bx.REG_CTRL, te.CTRL_ENABLE).go()
    script.until(refill).reg(bx.REG_CFG_RATE, 1 | (BURST << 16))
    script.finish()
    return te.Plan("resync_refused", script, source.beats)


@functools.lru_cache(maxsize=None)
def plan_confirm_zero():
    img = te.make_image("gross", 12, 6, 0.30)
    faults = (F("tag_restart", RESTART), F("tag_jump", JUMP, value=JUMP_BY))
    source = te.stream("gross", ROUNDS, stim.SEEDS["faults"], 0.30, faults=faults,
                       tag_start=TAG_START)
    refill = max(beat.cycle for beat, origin in zip(source.beats, source.origin)
                 if origin["round"] == REFILL - 1) + 64
    script = te.Script().load(img)
    script.reg(bx.REG_CFG_INGEST, INGEST_CONFIRM_ZERO)
    script.read(bx.REG_CFG_INGEST)
    script.reg(bx.REG_CFG_RATE, BURST << 16)
    script.reg(bx.REG_CTRL, te.CTRL_ENABLE).go()
    script.until(refill).reg(bx.REG_CFG_RATE, 1 | (BURST << 16))
    script.finish()
    return te.Plan("resync_confirm_zero", script, source.beats)


def test_refused_resync_keeps_numbering(sims):
    outcome = sims.run(plan_refused_resync(), latency_limit=BOUND)
    if outcome.models:
        stream = outcome.models[0].all_streams[0]
        tags = [TAG_START + r for r in range(RESTART)] + list(range(ROUNDS - RESTART))
        if [r.tag for r in stream.rounds] != tags:
            outcome.fail(f"model round tags {[r.tag for r in stream.rounds]}, expected {tags}")
        erased = [r.number for r in stream.rounds if r.erased]
        if erased != list(range(RESTART, REFILL)):
            outcome.fail(f"model erased rounds {erased}, expected {RESTART}..{REFILL - 1}")
        seen = outcome.models[0].counter_values
        if (seen["RESYNC"], seen["MISSING"]) != (1, REFILL - RESTART):
            outcome.fail(f"model counted RESYNC {seen['RESYNC']}, MISSING {seen['MISSING']}")
    if outcome.log.done:
        for name, want in (("RESYNC", 1), ("MISSING", REFILL - RESTART)):
            got = outcome.last_read(bx.REG_COUNTER0 + 4 * bx.FAULT[name])
            if got != want:
                outcome.fail(f"{name} reads {got}, expected {want}")
    te.save_summary(outcome)
    assert not outcome.failures, outcome.report()


def test_confirm_zero_acts_as_one(sims):
    outcome = sims.run(plan_confirm_zero(), latency_limit=BOUND)
    reads = [entry[2] for entry in outcome.reads(bx.REG_CFG_INGEST)]
    if not reads:
        outcome.fail("CFG_INGEST was not read back")
    elif reads[0] != INGEST_CONFIRM_ZERO:
        outcome.fail(f"CFG_INGEST reads {reads[0]:#x}, expected {INGEST_CONFIRM_ZERO:#x}")
    if outcome.models:
        stream = outcome.models[0].all_streams[0]
        tags = ([TAG_START + r for r in range(RESTART)] + list(range(JUMP - RESTART))
                + [JUMP - RESTART + JUMP_BY + r for r in range(ROUNDS - JUMP)])
        if [r.tag for r in stream.rounds] != tags:
            outcome.fail(f"model round tags {[r.tag for r in stream.rounds]}, expected {tags}")
        erased = [r.number for r in stream.rounds if r.erased]
        if erased != list(range(RESTART, REFILL)):
            outcome.fail(f"model erased rounds {erased}, expected {RESTART}..{REFILL - 1}")
        seen = outcome.models[0].counter_values
        if (seen["RESYNC"], seen["MISSING"]) != (2, REFILL - RESTART):
            outcome.fail(f"model counted RESYNC {seen['RESYNC']}, MISSING {seen['MISSING']}")
    if outcome.log.done:
        for name, want in (("RESYNC", 2), ("MISSING", REFILL - RESTART)):
            got = outcome.last_read(bx.REG_COUNTER0 + 4 * bx.FAULT[name])
            if got != want:
                outcome.fail(f"{name} reads {got}, expected {want}")
    te.save_summary(outcome)
    assert not outcome.failures, outcome.report()
