# =============================================================================
# test_top.py : tol_top end-to-end tests against the block model
# =============================================================================
"""End-to-end tests of tol_top on tb_top.

Every run is replayed on the bit-exact block model from the transfers seen
at the ports. Records are compared beat by beat, logged register reads and
every response against the model, and each window's latency is measured
from its deadline start. The simulations of all selected tests start
together on first use (see topenv.Batch). Soak runs need TOL_LONG=1.
"""

import copy
import functools
import os
import sys

import numpy as np
import pytest

import test_top_random as top_random
import topenv as te
from topenv import BOUND, CTRL_ENABLE, CTRL_FLUSH, CTRL_SWAP, PERIOD, START
from tolmodel import bitexact as bx
from tolmodel import gf2, image, stim

LONG = os.environ.get("TOL_LONG") == "1"
ITER_LEN_DEFAULT = 144 | (144 << 16)
F = stim.Fault


# =============================================================================
# Fixtures and helpers
# =============================================================================

@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected tests."""
    binary = te.build_top()
    plans = te.selected_plans(request, sys.modules[__name__], LONG)
    batch = te.Batch(binary, plans)
    yield batch
    batch.close()


def check(outcome):
    te.save_summary(outcome)
    assert not outcome.failures, outcome.report()


def counters(outcome):
    """Counter values the design reported at the end of the run."""
    return {name: outcome.last_read(bx.REG_COUNTER0 + 4 * i)
            for i, name in enumerate(bx.FAULTS)}


def model_counters(outcome):
    return outcome.models[-1].counter_values


def headers(outcome, stream=None):
    return [te.header(record.beats) for _, _, record, view, _ in outcome.matched
            if stream is None or view.stream == stream]


def close_of(stimulus, number):
    """Digitizer cycle of the last beat of round number."""
    return max(b.cycle for b, o in zip(stimulus.beats, stimulus.origin)
               if o["round"] == number)


def read_back_rows(script, img):
    """Read the active row tables of both types back through the table port."""
    for ptype, table in enumerate(img.tables):
        for g in range(table.g):
            for k in range(table.params.NCP):
                for half in (0, 1):
                    word = 2 * (g * table.params.NCP + k) + half
                    script.table_read(image.table_address(ptype, image.TAB_ROW, word,
                                                          copy=1))


def rows_from_log(outcome, img):
    """Check matrices rebuilt from the row words the design returned."""
    matrices = []
    for ptype, table in enumerate(img.tables):
        words = {}
        for read in outcome.log.table_reads:
            addr = read["addr"]
            if (addr >> 19) & 1 and (addr >> 18) & 1 == ptype \
                    and (addr >> 15) & 7 == image.TAB_ROW:
                words[(addr >> 3) & 0xFFF] = read["data"]
        matrices.append(te.matrix_from_row_words(words, table.n, table.m, table.g,
                                                 table.params.NCP))
    return matrices


# =============================================================================
# Checker
# =============================================================================

def drain_request(log):
    return [w[0] for w in log.reg_writes
            if w[1] == bx.REG_CTRL and w[2] & te.CTRL_DRAIN][0]


def record_ends(log):
    return [i for i, entry in enumerate(log.outputs) if entry[2]]


def move_records(log, first, cycle):
    """Delay output beats from index first on so that beat first is at cycle."""
    shift = cycle - log.outputs[first][0]
    assert shift > 0
    log.outputs[first:] = [(c + shift, d, last) for c, d, last in log.outputs[first:]]


def test_checker_catches_each_fault():
    """The comparison passes an ideal log and fails each planted fault."""
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 30, stim.SEEDS["nominal"], 0.30)
    ideal = te.synthetic_log(img, source.beats)
    outcome = te.evaluate("checker_ideal", ideal, latency_limit=BOUND)
    assert not outcome.failures, outcome.report()
    assert len(outcome.matched) == 5 and len(outcome.latencies) == 5
    assert [(d["first"], d["rule"], d["seen"]) for d in outcome.drains] == [(18, False, False)]
    assert outcome.drains[0]["close"] == ideal.beats[-1][0]

    # records of the final window at round 18, as if it had started after the drain
    final_at_18 = functools.partial(te.synthetic_log, img, source.beats,
                                    drain_start=lambda stream, first: first == 18 or None)
    assert [te.header(r.beats)["final"] for r in te.records_in(final_at_18(), (0, None))] \
        == [0, 0, 0, 1]

    def evaluate(log, **options):
        return te.evaluate("checker_planted", log, latency_limit=BOUND, **options).failures

    def planted(change):
        log = copy.deepcopy(ideal)
        change(log)
        return evaluate(log)

    def flip(log):
        cycle, data, last = log.outputs[20]
        log.outputs[20] = (cycle, data ^ (1 << 9), last)

    def drop_record(log):
        ends = record_ends(log)
        del log.outputs[ends[0] + 1:ends[1] + 1]

    def late_record(log):
        log.outputs = [(c + BOUND, d, last) for c, d, last in log.outputs]

    def counter(log):
        at = [i for i, entry in enumerate(log.logged)
              if entry[1] == bx.REG_COUNTER0 + 4 * bx.FAULT["LATE"]][0]
        cycle, addr, value, resp, tag = log.logged[at]
        log.logged[at] = (cycle, addr, value + 1, resp, tag)

    def irq_level(log):
        at = [e for e in log.logged if e[1] == bx.REG_IRQ_STATUS][0][0]
        log.irq.append((at - 1, 1))

    for change in (flip, drop_record, late_record, counter, irq_level):
        assert planted(change), f"planted fault {change.__name__} was not caught"

    # Drain split at the edges of each figure of section 5.3. Q is the drain
    # request, C the closing beat of round 29, E the first beat of the
    # previous record and L the last beat of the record before that.
    def final_too_early():
        return final_at_18(), {}

    def final_at_close_margin():
        return final_at_18(drain_after=te.SPLIT_CLOSE_MARGIN), {}

    def final_engines_free(margin=te.SPLIT_ENGINES_FREE):
        log = final_at_18()
        move_records(log, record_ends(log)[1] + 1, drain_request(log) + margin)
        return log, {}

    def final_swap_late(travel=te.SPLIT_REQUEST_TRAVEL + 1):
        log = final_at_18()
        request = drain_request(log)
        log.reg_writes.append((request + travel, bx.REG_CTRL, te.CTRL_ENABLE | te.CTRL_SWAP,
                               0xF, te.OKAY))
        return log, {}

    def ordinary_after_close():
        return te.synthetic_log(img, source.beats, drain_after=te.SPLIT_AFTER_CLOSE), {}

    def ordinary_too_late(margin=te.SPLIT_BEFORE_READOUT, overflowed=False):
        log = copy.deepcopy(ideal)
        ends = record_ends(log)
        move_records(log, ends[0] + 1,
                     drain_request(log) + margin - (ends[1] - ends[0] - 1))
        options = dict(overflow=lambda segment, stream, number: number == 29) \
            if overflowed else {}
        return log, options

    for make in (final_too_early, final_at_close_margin, final_engines_free,
                 final_swap_late, ordinary_after_close, ordinary_too_late):
        log, options = make()
        failures = evaluate(log, **options)
        assert any("wrong split" in f for f in failures), \
            f"planted split {make.__name__} was not caught: {failures[:3]}"

    # one cycle inside each edge either split is allowed
    allowed = {
        "final_close_margin": (final_at_18(drain_after=te.SPLIT_CLOSE_MARGIN - 1), {}),
        "final_engines_busy": final_engines_free(te.SPLIT_ENGINES_FREE + 1),
        "final_swap_pending": final_swap_late(te.SPLIT_REQUEST_TRAVEL),
        "ordinary_after_close": (te.synthetic_log(img, source.beats,
                                                  drain_after=te.SPLIT_AFTER_CLOSE + 1), {}),
        "ordinary_readout": ordinary_too_late(te.SPLIT_BEFORE_READOUT - 1),
        "ordinary_overflowed": ordinary_too_late(overflowed=True),
    }
    for name, (log, options) in allowed.items():
        failures = evaluate(log, **options)
        assert not any("wrong split" in f for f in failures), (name, failures[:3])
        if name in ("final_close_margin", "ordinary_after_close"):
            assert not failures, (name, failures[:3])


# =============================================================================
# 1 Default code, min-sum layered
# =============================================================================

NOMINAL = [(0.30, 60), (0.25, 36)]


@functools.lru_cache(maxsize=None)
def plan_nominal_layered(sigma, rounds):
    img = te.make_image("gross", 12, 6, sigma)
    source = te.stream("gross", rounds, stim.SEEDS["nominal"], sigma)
    script = te.Script().load(img)
    read_back_rows(script, img)
    script.reg(bx.REG_CTRL, CTRL_ENABLE).go()
    script.finish()
    return te.Plan(f"nominal_{sigma:.2f}", script, source.beats, extra=dict(img=img))


@pytest.mark.parametrize("sigma,rounds", NOMINAL)
def test_nominal_layered(sims, sigma, rounds):
    plan = plan_nominal_layered(sigma, rounds)
    outcome = sims.run(plan, latency_limit=BOUND)
    te.check_latency_max(outcome)
    if outcome.last_read(bx.REG_ITER_LEN) != ITER_LEN_DEFAULT:
        outcome.fail(f"ITER_LEN reads {outcome.last_read(bx.REG_ITER_LEN):08x}, the "
                     f"default table iterates in 144 cycles")

    # loaded tables over GF(2)
    hx, hz = rows_from_log(outcome, plan.extra["img"])
    code = te.code_of("gross")
    if not np.array_equal(hx, code.h(0)) or not np.array_equal(hz, code.h(1)):
        outcome.fail("row tables read back from the active copy differ from H_X, H_Z")
    try:
        gf2.check_css(hx, hz)
    except AssertionError as error:
        outcome.fail(f"loaded tables: {error}")
    converged = te.converged_windows_reproduce(outcome, code)
    te.note(f"{outcome.name}: {converged} converged window types checked over GF(2)")
    if not converged:
        outcome.fail("no window type converged, the GF(2) check of the records ran on nothing")
    if len(outcome.matched) < (rounds - 12) // 6 + 2:
        outcome.fail(f"only {len(outcome.matched)} records for {rounds} rounds")
    check(outcome)


# =============================================================================
# 2 Schedules, window shapes and backpressure
# =============================================================================

VARIANTS = {
    "flooding": dict(w=12, c=6, rounds=36, algo=te.ALGO_FLOODING, bp=0, limit=BOUND),
    "w2_c1": dict(w=2, c=1, rounds=24, algo=0, bp=0, limit=None),
    "w12_c11": dict(w=12, c=11, rounds=46, algo=0, bp=0, limit=None),
    "bp30": dict(w=12, c=6, rounds=30, algo=0, bp=30, limit=None),
    "bp70": dict(w=12, c=6, rounds=30, algo=0, bp=70, limit=None),
}


@functools.lru_cache(maxsize=None)
def plan_variants(variant):
    v = VARIANTS[variant]
    extra = [(bx.REG_CFG_ALGO, (12 << 4) | v["algo"])] if v["algo"] else []
    img = te.make_image("gross", v["w"], v["c"], 0.30, extra)
    source = te.stream("gross", v["rounds"], stim.SEEDS["stats"], 0.30)
    script = te.Script().start(img)
    script.finish()
    return te.Plan(f"variant_{variant}", script, source.beats, bp=v["bp"])


@pytest.mark.parametrize("variant", list(VARIANTS))
def test_variants(sims, variant):
    v = VARIANTS[variant]
    outcome = sims.run(plan_variants(variant), latency_limit=v["limit"])
    if len(outcome.matched) < 4:
        outcome.fail(f"only {len(outcome.matched)} records")
    if outcome.models and model_counters(outcome)["OVERFLOW"]:
        outcome.fail("model saw ring overflow, the variant no longer runs at speed")
    check(outcome)


# =============================================================================
# 3 Front end
# =============================================================================

FRONT_END = {
    "clipped_absent": dict(faults=(F("all_clipped", 8), F("missing", 14)),
                           options=dict(clip_rate=0.004, leak_rate=0.004),
                           hits=("CLIPPED", "LEAK", "MISSING")),
    "repeated_late_order": dict(faults=(F("repeated", 5), F("late", 9, lag=2),
                                        F("out_of_order", 15)),
                                options={}, hits=("LATE",)),
    "corrupt_tag": dict(faults=(F("corrupt_tag", 6, beat=10, bit=0),
                                F("corrupt_tag", 12, beat=3, bit=12),
                                F("corrupt_tag", 17, beat=53, bit=2)),
                        options={}, hits=("CORRUPT_TAG",)),
    "tag_restart": dict(faults=(F("tag_restart", 8),), options=dict(tag_start=1000),
                        hits=("RESYNC", "CORRUPT_TAG")),
    "tag_rapid_jump": dict(faults=(F("tag_rapid", 6), F("tag_jump", 14, value=5)),
                           options={}, hits=("CORRUPT_TAG", "MISSING")),
    "partial": dict(faults=(F("partial", 7, beat=20, count=10),
                            F("partial", 13, beat=44, count=10)),
                    options={}, hits=()),
    "dup_malformed": dict(faults=(F("dup_beat", 5, beat=7),
                                  F("malformed_type", 9, beat=2, value=3),
                                  F("malformed_align", 13, beat=4),
                                  F("malformed_range", 17, beat=30)),
                          options={}, hits=("DUP_BEAT", "MALFORMED")),
}


@functools.lru_cache(maxsize=None)
def plan_front_end(case):
    spec = FRONT_END[case]
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 24, stim.SEEDS["faults"], 0.30, faults=spec["faults"],
                       **spec["options"])
    script = te.Script().start(img)
    script.finish()
    return te.Plan(f"front_{case}", script, source.beats)


@pytest.mark.parametrize("case", list(FRONT_END))
def test_front_end(sims, case):
    outcome = sims.run(plan_front_end(case), latency_limit=BOUND)
    if outcome.models:
        seen = model_counters(outcome)
        for name in FRONT_END[case]["hits"]:
            if not seen[name]:
                outcome.fail(f"stimulus did not reach {name} in the model")
    check(outcome)


def committed_tags(outcome):
    tags = []
    for h in headers(outcome):
        tags += [(h["tag"] + t) & 0xFFFF for t in range(h["commit"])]
    return tags


@functools.lru_cache(maxsize=None)
def plan_drain_with_backlog():
    rounds = 30
    img = te.make_image("gross", 12, 1, 0.30)
    source = te.stream("gross", rounds, stim.SEEDS["timing"], 0.30)
    script = te.Script().start(img)
    for r in range(13, rounds, 4):
        script.until(START + r * PERIOD + 400).peek(bx.REG_STATUS)
    script.drain(source.beats[-1].cycle + 8)
    script.peek(bx.REG_STATUS)
    script.finish(drain=False, settle=4 * BOUND)
    return te.Plan("drain_backlog", script, source.beats, extra=dict(rounds=rounds))


def test_drain_with_backlog(sims):
    plan = plan_drain_with_backlog()
    rounds = plan.extra["rounds"]
    outcome = sims.run(plan)
    tags = committed_tags(outcome)
    if sorted(tags) != list(range(rounds)):
        outcome.fail(f"committed tags {sorted(tags)} are not rounds 0..{rounds - 1} "
                     f"once each")
    finals = [h for h in headers(outcome) if h["final"]]
    if len(finals) != 1 or finals[0]["length"] > 12 \
            or finals[0]["commit"] != finals[0]["length"]:
        outcome.fail(f"final windows {finals}")
    if outcome.last_read(bx.REG_CTRL) & te.CTRL_DRAIN:
        outcome.fail("the drain never completed")
    if [d["rule"] for d in outcome.drains] != [True]:
        outcome.fail(f"the backlog did not decide the split at the drain: {outcome.drains}")
    backlog = max(((entry[2] >> 16) & 0x1F for entry in outcome.reads(bx.REG_STATUS)),
                  default=None)
    te.note(f"{outcome.name}: largest BACKLOG read {backlog}")
    check(outcome)


@functools.lru_cache(maxsize=None)
def plan_late_drain():
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 20, stim.SEEDS["nominal"], 0.30)
    script = te.Script().start(img)
    script.drain(source.beats[-1].cycle + BOUND + 1000)
    script.poll(bx.REG_CTRL, te.CTRL_DRAIN, 0)
    script.finish(drain=False, settle=64)
    return te.Plan("drain_late", script, source.beats)


def test_late_drain(sims):
    outcome = sims.run(plan_late_drain(), latency_limit=BOUND)
    finals = [h for h in headers(outcome) if h["final"]]
    if len(finals) != 1:
        outcome.fail(f"{len(finals)} final records")
    else:
        h = finals[0]
        if (h["length"], h["commit"]) != (8, 8):
            outcome.fail(f"final window L {h['length']} C {h['commit']}, expected 8 and 8")
        if h["budget_x"] or h["budget_z"] or h["iter_x"] == 0 or h["iter_z"] == 0:
            outcome.fail(f"final window did not decode freely: {h}")
    check(outcome)


# Drains at the edges of the split figures of interface section 5.3, one
# after every twelfth round, so each drain point ends a full window. The
# first and second drains are decided (final, ordinary), the others fall one
# cycle inside an edge, where either split is allowed.
SPLIT_EDGES = ((te.SPLIT_AFTER_CLOSE, True), (te.SPLIT_CLOSE_MARGIN, False),
               (te.SPLIT_AFTER_CLOSE + 1, None), (te.SPLIT_CLOSE_MARGIN - 1, None))


@functools.lru_cache(maxsize=None)
def plan_drain_split_edges():
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 12 * len(SPLIT_EDGES), stim.SEEDS["nominal"], 0.30)
    script = te.Script().start(img)
    for index, (offset, _) in enumerate(SPLIT_EDGES):
        script.drain(close_of(source, 12 * index + 11) + offset)
    script.poll(bx.REG_CTRL, te.CTRL_DRAIN, 0)
    script.finish(drain=False, settle=64)
    return te.Plan("drain_split_edges", script, source.beats)


def test_drain_split_edges(sims):
    outcome = sims.run(plan_drain_split_edges(), latency_limit=BOUND)
    placed = [(d["request"] - d["close"] if d["close"] is not None else None, d["rule"])
              for d in outcome.drains]
    if placed != list(SPLIT_EDGES):
        outcome.fail(f"drains placed at (Q - C, rule) {placed}, expected {list(SPLIT_EDGES)}")
    finals = [h for h in headers(outcome) if h["final"]]
    te.note(f"{outcome.name}: final windows at rounds "
            f"{[h['tag'] for h in finals]}, drains {placed}")
    if outcome.last_read(bx.REG_CTRL) & te.CTRL_DRAIN:
        outcome.fail("the last drain never completed")
    check(outcome)


# A drain after round 5 at W 12 leaves six rounds for one final window,
# whatever the split figures give, and a later swap sets W to that length.
# A cap of 8 keeps the windows short.
@functools.lru_cache(maxsize=None)
def plan_drain_before_window_change():
    capped = [(bx.REG_CFG_ITER, 8)]
    base = te.make_image("gross", 12, 6, 0.30, capped)
    short = te.make_image("gross", 6, 3, 0.30, capped)
    source = te.stream("gross", 12, stim.SEEDS["nominal"], 0.30)
    script = te.Script().start(base)
    script.drain(close_of(source, 5) + 200)
    script.poll(bx.REG_CTRL, te.CTRL_DRAIN, 0)
    script.stage(short)
    script.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.poll(bx.REG_CTRL, CTRL_SWAP, 0).read(bx.REG_STATUS)
    script.finish()
    return te.Plan("drain_before_window_change", script, source.beats)


def test_drain_before_window_change(sims):
    outcome = sims.run(plan_drain_before_window_change(), latency_limit=BOUND)
    shapes = [(h["length"], h["commit"], h["final"]) for h in headers(outcome)]
    if shapes[:2] != [(6, 6, 1), (6, 3, 0)]:
        outcome.fail(f"windows of (L, C, final) {shapes}, expected the final window of "
                     f"rounds 0 to 5 and then windows of W 6, C 3")
    check(outcome)


# =============================================================================
# Ring overflow
# =============================================================================

# Every window runs to the iteration cap, so window 1 cannot load before the
# stream has ended. Rounds 0 to 23 fill the ring, no slot frees while the
# digitizer sends, and every later round overflows.
OVERFLOW = dict(rounds=28, sigma=0.40, cap=96)


@functools.lru_cache(maxsize=None)
def plan_ring_overflow():
    rounds, sigma, cap = OVERFLOW["rounds"], OVERFLOW["sigma"], OVERFLOW["cap"]
    extra = [(bx.REG_CFG_ITER, cap), (bx.REG_CFG_LATENCY, 0xFFFF), (bx.REG_CFG_BUDGET, 0)]
    img = te.make_image("gross", 12, 6, sigma, extra)
    source = te.stream("gross", rounds, stim.SEEDS["stats"], sigma)
    script = te.Script().start(img)
    script.finish()
    longest = START + rounds * PERIOD + 5 * cap * te.ITER_CYCLES + 3 * BOUND + 10000
    return te.Plan("ring_overflow", script, source.beats,
                   max_cycles=script.go_at + longest)


def test_ring_overflow(sims):
    rounds = OVERFLOW["rounds"]
    overflowed = list(range(te.RING_ROUNDS, rounds))
    outcome = sims.run(plan_ring_overflow(),
                       overflow=lambda segment, stream, number: number >= te.RING_ROUNDS)
    if not outcome.models or not outcome.models[0].windows:
        outcome.fail("the model decoded no window")
        check(outcome)
    model = outcome.models[0]

    # Window 1 loads no earlier than window 0's start plus its iterations, and
    # window 0 starts no earlier than the close of round 11.
    stream = model.all_streams[0]
    first = model.windows[0]
    iterations = max(t["result"].iterations for t in first.types)
    freed = stream.rounds[11].closed_at + iterations * te.ITER_CYCLES
    last_beat = max(b[0] for b in outcome.log.beats)
    if freed <= last_beat:
        outcome.fail(f"window 1 may load in cycle {freed}, before the last beat in cycle "
                     f"{last_beat}, so the overflowed rounds are not decided")
    if len(stream.rounds) != rounds:
        outcome.fail(f"model created {len(stream.rounds)} rounds, expected {rounds}")
    seen = [r.number for r in stream.rounds if r.overflow]
    if seen != overflowed:
        outcome.fail(f"model overflowed rounds {seen}, expected {overflowed}")
    if model_counters(outcome)["OVERFLOW"] != len(overflowed):
        outcome.fail(f"model counted {model_counters(outcome)['OVERFLOW']} OVERFLOW")
    if outcome.log.done and counters(outcome)["OVERFLOW"] != len(overflowed):
        outcome.fail(f"OVERFLOW reads {counters(outcome)['OVERFLOW']}, expected "
                     f"{len(overflowed)} for rounds {overflowed[0]}..{overflowed[-1]}")
    if not any(h["erased"] for h in headers(outcome)):
        outcome.fail("no record shows the overflowed rounds as erased")
    check(outcome)


# =============================================================================
# 4 Registers and tables
# =============================================================================

@functools.lru_cache(maxsize=None)
def plan_registers_after_reset():
    script = te.Script()
    for addr in te.ALL_REGISTERS:
        script.read(addr)
    for addr in (0x05C, 0x0FC, 0x13C, 0x200, 0xFFC):
        script.read(addr)
    script.reg_resp(0x05C, 0x12345678, 0xF, te.DECERR)
    script.reg_resp(bx.REG_ID, 0xFFFFFFFF, 0xF, te.OKAY).read(bx.REG_ID)
    script.reg_resp(bx.REG_WINDOWS, 0xFFFFFFFF, 0xF, te.OKAY).read(bx.REG_WINDOWS)
    script.reg_resp(bx.REG_IRQ_ENABLE, 0xFFFFFFFF, 0x1, te.OKAY).read(bx.REG_IRQ_ENABLE)
    script.reg_resp(bx.REG_CFG_WINDOW, 0x00000605, 0x3, te.OKAY).read(bx.REG_CFG_WINDOW)
    script.reg_resp(bx.REG_CFG_LATENCY, 0xFFFFAB00, 0x2, te.OKAY).read(bx.REG_CFG_LATENCY)
    script.reg(bx.REG_CFG_LATENCY, BOUND)

    # interrupt from beats dropped while no stream runs
    script.reg(bx.REG_IRQ_ENABLE, 1 << bx.FAULT["FLUSHED"])
    script.irq(0).go().end_stream().wait(16).irq(1)
    script.read(bx.REG_IRQ_STATUS).read(bx.REG_COUNTER0 + 4 * bx.FAULT["FLUSHED"])
    script.reg(bx.REG_IRQ_STATUS, 1 << bx.FAULT["FLUSHED"]).irq(0).read(bx.REG_IRQ_STATUS)
    script.reg(bx.REG_COUNTER0 + 4 * bx.FAULT["FLUSHED"], 0)
    script.read(bx.REG_COUNTER0 + 4 * bx.FAULT["FLUSHED"])

    # table port responses, clamping and CRC
    noise = image.table_address(0, image.TAB_NOISE, 3)
    script.table_write(noise, 0x4000_0010_FFFF_07C2, 0xFF, te.OKAY)
    script.table_check(noise, 0x4000_07C2_45D0_07C2)
    script.table_write(image.table_address(1, image.TAB_GROUP, 2), 0x0000_0000_0000_0420,
                       0x0F, te.OKAY)
    script.table_write(image.table_address(0, image.TAB_ROW, 5, copy=1), 1, 0xFF, te.SLVERR)
    script.table_write((7 << 15) | 8, 1, 0xFF, te.DECERR)
    script.table_write(image.table_address(0, image.TAB_GROUP, 36), 1, 0xFF, te.DECERR)
    script.table_write(image.table_address(0, image.TAB_ROW, 2 * 36 * 32), 1, 0xFF,
                       te.DECERR)
    script.table_burst_kind(image.table_address(0, image.TAB_CMAP, 1), 5, 0xFF, 0, 3,
                            te.SLVERR)
    script.table_burst_kind(image.table_address(0, image.TAB_CMAP, 2), 5, 0xFF, 1, 2,
                            te.SLVERR)
    script.table_write(image.table_address(0, image.TAB_CMAP, 3) + 4, 5, 0xFF, te.SLVERR)
    script.table_read((7 << 15) | 16)
    for addr in (bx.REG_CRC_VALUE, bx.REG_COUNTER0 + 4 * bx.FAULT["CLAMPED"],
                 bx.REG_COUNTER0 + 4 * bx.FAULT["TABLE_WRITE"]):
        script.read(addr)
    script.reg(bx.REG_CTRL, te.CTRL_CRC_CLEAR).read(bx.REG_CTRL).read(bx.REG_CRC_VALUE)
    script.wait(8)
    for addr in te.FINAL_READS:
        script.read(addr)
    beats = te.stream("gross", 1, stim.SEEDS["small"]).beats[:6]
    return te.Plan("registers", script, beats)


def test_registers_after_reset(sims):
    outcome = sims.run(plan_registers_after_reset())
    flushed = outcome.reads(bx.REG_COUNTER0 + 4 * bx.FAULT["FLUSHED"])
    if len(flushed) < 2 or flushed[1][2] != 6:
        outcome.fail(f"FLUSHED reads {flushed[1:2]} after six beats without a stream")
    check(outcome)


@functools.lru_cache(maxsize=None)
def plan_swap_mid_window():
    base = te.make_image("gross", 12, 6, 0.30)
    noisy = te.make_image("gross", 12, 6, 0.25)
    capped = te.make_image("gross", 12, 6, 0.25, [(bx.REG_CFG_ITER, 2),
                                                  (bx.REG_CFG_ALGO, 10 << 4)])
    source = te.stream("gross", 30, stim.SEEDS["nominal"], 0.30)
    script = te.Script().start(base)

    # noise swap while round 4 is open, before any window runs
    script.stage(noisy)
    script.until(START + 4 * PERIOD + 20).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.poll(bx.REG_CTRL, CTRL_SWAP, 0).read(bx.REG_STATUS)

    # staged change requested while window 1 decodes, then a shadow write
    script.stage(capped)
    script.until(close_of(source, 17) + 120).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.read(bx.REG_CTRL).read(bx.REG_STATUS)
    script.table_write(image.table_address(0, image.TAB_NOISE, 0), 0x1000, 0xFF, te.SLVERR)
    script.read(bx.REG_COUNTER0 + 4 * bx.FAULT["TABLE_WRITE"])
    script.poll(bx.REG_CTRL, CTRL_SWAP, 0).read(bx.REG_STATUS)
    script.finish()
    return te.Plan("swap_mid_window", script, source.beats)


def test_swap_mid_window(sims):
    outcome = sims.run(plan_swap_mid_window(), timed=True, latency_limit=BOUND)
    ctrl = outcome.reads(bx.REG_CTRL)
    if not ctrl or not ctrl[0][2] & CTRL_SWAP:
        outcome.fail("CTRL.SWAP did not read pending right after the request mid-window")
    heads = headers(outcome)
    if len(heads) < 4:
        outcome.fail(f"{len(heads)} records")
    else:
        if heads[1]["iter_x"] <= 2 and heads[1]["iter_z"] <= 2:
            outcome.fail("window 1 ran no more than the new cap, the swap was not mid-window")
        late = [h for h in heads[2:] if h["iter_x"] > 2 or h["iter_z"] > 2]
        if late:
            outcome.fail(f"windows after the swap ran more than the new cap: {late[:2]}")
    check(outcome)


@functools.lru_cache(maxsize=None)
def plan_swap_refusals():
    base = te.make_image("gross", 12, 6, 0.30)
    wrong_crc = te.make_image("gross", 12, 6, 0.30)
    wrong_crc.registers = [(a, v ^ 1 if a == bx.REG_CRC_EXPECT else v)
                           for a, v in wrong_crc.registers]
    bad_window = te.make_image("gross", 12, 6, 0.30, [(bx.REG_CFG_WINDOW, 12 | (12 << 8))])
    other_size = te.make_image("bb72", 12, 6, 0.30)
    script = te.Script().load(base)
    script.reg(bx.REG_CTRL, CTRL_ENABLE)
    for img in (wrong_crc, bad_window, other_size):
        script.load(img, ctrl=CTRL_ENABLE)
        script.read(bx.REG_CTRL).read(bx.REG_CRC_VALUE)
        for name in ("CRC", "SWAP_REFUSE"):
            script.read(bx.REG_COUNTER0 + 4 * bx.FAULT[name])
    script.load(base, ctrl=CTRL_ENABLE)
    script.wait(16)
    for addr in te.FINAL_READS + [bx.REG_CODE_N, bx.REG_CFG_WINDOW]:
        script.read(addr)
    return te.Plan("swap_refusals", script)


def test_swap_refusals(sims):
    outcome = sims.run(plan_swap_refusals())
    reasons = [(entry[2] >> 3) & 7 for entry in outcome.reads(bx.REG_STATUS)]
    refused = [(entry[2] >> 2) & 1 for entry in outcome.reads(bx.REG_STATUS)]
    if reasons != [0, 1, 2, 3, 3, 3] or refused != [0, 1, 1, 1, 0, 0]:
        outcome.fail(f"STATUS REFUSAL sequence {reasons}, SWAP_REFUSED {refused}; "
                     f"expected [0, 1, 2, 3, 3, 3] and [0, 1, 1, 1, 0, 0]")
    check(outcome)


# A refused swap ends once window 0's readout has ended, before its record
# offers its first beat. The host polls SWAP and writes the next image at
# once, so its first beats reach the shadow before that record leaves. The
# accepted swap is requested in window 2, so window 3 takes W 4, C 2.
@functools.lru_cache(maxsize=None)
def plan_tables_after_refused_swap():
    capped = [(bx.REG_CFG_ITER, 8)]
    base = te.make_image("gross", 6, 3, 0.30, capped)
    wrong_crc = te.make_image("gross", 6, 3, 0.30, capped)
    wrong_crc.registers = [(a, v ^ 1 if a == bx.REG_CRC_EXPECT else v)
                           for a, v in wrong_crc.registers]
    narrow = te.make_image("gross", 4, 2, 0.30, capped)
    source = te.stream("gross", 14, stim.SEEDS["nominal"], 0.30)
    script = te.Script().start(base)
    script.stage(wrong_crc)
    script.until(close_of(source, 5) + 100).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.poll(bx.REG_CTRL, CTRL_SWAP, 0)
    script.stage(narrow)
    script.until(close_of(source, 11) + 300).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.poll(bx.REG_CTRL, CTRL_SWAP, 0).read(bx.REG_STATUS)
    script.finish()
    return te.Plan("tables_after_refused_swap", script, source.beats)


def test_tables_after_refused_swap(sims):
    plan = plan_tables_after_refused_swap()
    log, seconds, problems = sims.submit(plan).result()
    outcome = te.evaluate(plan.name, log, latency_limit=BOUND,
                          replay=top_random.observed_replay)
    outcome.sim_seconds = seconds
    outcome.failures[:0] = [f"{plan.name}: {problem}" for problem in problems]
    te.note(outcome.summary())
    swaps = [w[0] for w in log.reg_writes if w[1] == bx.REG_CTRL and w[2] & CTRL_SWAP]
    records = [r for r in te.records_in(log, te.segments(log)[0]) if r.complete]
    if len(swaps) < 3 or len(records) < 5:
        outcome.fail(f"{len(swaps)} SWAP writes and {len(records)} records")
    else:
        written = [b.cycle for b in log.table_writes if swaps[1] < b.cycle < swaps[2]]
        if not written or written[0] >= records[0].first:
            outcome.fail(f"the first table burst after the refused swap came in cycle "
                         f"{written[:1]}, not before window 0's record at {records[0].first}")
        shapes = [(h["length"], h["commit"]) for h in headers(outcome)]
        if shapes[:4] != [(6, 3)] * 3 + [(4, 2)]:
            outcome.fail(f"windows of (L, C) {shapes}, expected three of (6, 3) and then "
                         f"(4, 2) after the second swap")
    check(outcome)


@functools.lru_cache(maxsize=None)
def plan_flush_and_size_change():
    first = te.stream("gross", 24, stim.SEEDS["nominal"], 0.30)
    flush_at = close_of(first, 17) + 100
    release = START + 24 * PERIOD + 3000
    second = te.stream("bb72", 20, stim.SEEDS["faults"], 0.30, start=release + 600,
                       tag_start=500)
    base = te.make_image("gross", 12, 6, 0.30)
    small = te.make_image("bb72", 12, 6, 0.30)
    script = te.Script().start(base)
    script.drain(flush_at - 60)
    script.until(flush_at).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH)
    script.read(bx.REG_CTRL).read(bx.REG_STATUS)
    script.load(small, ctrl=CTRL_ENABLE | CTRL_FLUSH)
    script.until(release).reg(bx.REG_CTRL, CTRL_ENABLE)
    script.finish()
    return te.Plan("flush_size_change", script, first.beats + second.beats)


def test_flush_and_size_change(sims):
    outcome = sims.run(plan_flush_and_size_change(), timed=True, latency_limit=BOUND)
    if outcome.log.done and not counters(outcome)["FLUSHED"]:
        outcome.fail("no beat was counted FLUSHED during the flush")
    streams = sorted({view.stream for _, _, _, view, _ in outcome.matched})
    if streams != [0, 1]:
        outcome.fail(f"records came from streams {streams}, expected both")
    heads = headers(outcome, stream=1)
    if not heads or heads[0]["window"] != 0 or heads[0]["tag"] != 500:
        outcome.fail(f"new stream does not start at window 0, tag 500: {heads[:1]}")
    check(outcome)


# Graph table words read from the active copy once the first record has left.
# No window is in decode then, because the stream stops before the last round
# of the second window, and none starts until the drain that follows.
IDLE_READS = [(ptype, select, word) for ptype in (0, 1)
              for select, word in ((image.TAB_ROW, 25), (image.TAB_CMAP, 3),
                                   (image.TAB_LAYER, 2))]


@functools.lru_cache(maxsize=None)
def plan_tables_after_window():
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 12, stim.SEEDS["nominal"], 0.30)
    script = te.Script().start(img)
    script.end_stream().records(1).wait(200)
    for ptype, select, word in IDLE_READS:
        script.table_read(image.table_address(ptype, select, word, copy=1))
    script.finish()
    return te.Plan("tables_after_window", script, source.beats, extra=dict(img=img))


def test_tables_after_window(sims):
    plan = plan_tables_after_window()
    outcome = sims.run(plan)
    words = {image.TAB_ROW: image.row_words, image.TAB_CMAP: image.cmap_words,
             image.TAB_LAYER: image.layer_words}
    reads = outcome.log.table_reads
    if len(reads) != len(IDLE_READS):
        outcome.fail(f"{len(reads)} of {len(IDLE_READS)} active table reads answered "
                     f"with no window in decode")
    for read, (ptype, select, word) in zip(reads, IDLE_READS):
        want = words[select](plan.extra["img"].tables[ptype])[word]
        if read["resp"] != te.OKAY or read["data"] != want:
            outcome.fail(f"active word {word} of table {select}, type {ptype}, read "
                         f"{read['data']:016x} ({read['resp']}), expected {want:016x}")
    if len(outcome.matched) != 2:
        outcome.fail(f"{len(outcome.matched)} records, expected window 0 and the final "
                     f"window")
    check(outcome)


# =============================================================================
# 5 Reset
# =============================================================================

FLUSHED_COUNTER = bx.REG_COUNTER0 + 4 * bx.FAULT["FLUSHED"]


@functools.lru_cache(maxsize=None)
def plan_reset_in_traffic():
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 40, stim.SEEDS["nominal"], 0.30)
    beat = source.beats[0]
    script = te.Script().start(img)

    # each reset is followed by an input beat and one access in its first cycle
    script.until(close_of(source, 17) + 300).first_beat(beat).reset(5)
    script.read(bx.REG_ID)
    for addr in te.FINAL_READS:
        script.read(addr)
    script.first_beat(beat).reset(3).reg(bx.REG_IRQ_ENABLE, 0x3FFFF)
    script.read(bx.REG_IRQ_ENABLE).read(FLUSHED_COUNTER)
    script.first_beat(beat).reset(3).table_read(image.table_address(0, image.TAB_ROW, 0))
    script.read(FLUSHED_COUNTER)
    script.first_beat(beat).reset(3)
    script.table_write(image.table_address(0, image.TAB_GROUP, 0), 0x401, 0xFF, te.OKAY)
    script.read(FLUSHED_COUNTER)
    script.reg(bx.REG_CTRL, te.CTRL_CRC_CLEAR)
    script.load(img)
    script.until(START + 24 * PERIOD + 400).reg(bx.REG_CTRL, CTRL_ENABLE)
    script.finish()
    return te.Plan("reset_in_traffic", script, source.beats)


def first_cycle_transfers(log, run):
    """Transfers of each port whose handshake fell in cycle run."""
    return {
        "stream beat": [b for b in log.beats if b[0] == run],
        "AXI4-Lite write": [w for w in log.reg_writes if w[0] == run],
        "AXI4-Lite read": [r for r in log.reg_reads if r[0] == run],
        "AXI4 write address": [b for b in log.table_writes if b.cycle == run],
        "AXI4 write data": [b for b in log.table_writes if b.beats and b.beats[0][0] == run],
        "AXI4 read": [r for r in log.table_reads if r["cycle"] == run],
    }


def test_reset_in_traffic(sims):
    outcome = sims.run(plan_reset_in_traffic())
    if len(outcome.models) != 5:
        outcome.fail(f"{len(outcome.models)} reset segments, expected 5")
    elif not outcome.models[-1].records:
        outcome.fail("no record after the reset")

    # first cycle after each reset: the armed beat and the scripted access;
    # AXI4 write data follows its address by one cycle (interface 11.1)
    wanted = [("AXI4-Lite read",), ("AXI4-Lite write",), ("AXI4 read",),
              ("AXI4 write address",)]
    for number, (run, ports) in enumerate(zip(outcome.log.runs[1:], wanted), 1):
        seen = first_cycle_transfers(outcome.log, run)
        for port in ("stream beat",) + ports:
            if len(seen[port]) != 1:
                outcome.fail(f"segment {number}: {len(seen[port])} {port} transfers in "
                             f"cycle {run}, the first after the reset, expected 1")
        if "AXI4 write address" in ports:
            data = first_cycle_transfers(outcome.log, run + 1)["AXI4 write data"]
            if len(data) != 1:
                outcome.fail(f"segment {number}: {len(data)} AXI4 write data transfers in "
                             f"cycle {run + 1}, the second after the reset, expected 1")
        if number < len(outcome.models):
            flushed = [e for e in outcome.models[number].events
                       if e[0] == run and e[1] == "FLUSHED"]
            if not flushed:
                outcome.fail(f"segment {number}: the model counted no FLUSHED beat in "
                             f"cycle {run}")
            if not [e for e in outcome.log.logged
                    if e[1] == FLUSHED_COUNTER and outcome.log.runs[number] <= e[0]
                    and (number + 1 >= len(outcome.log.runs)
                         or e[0] < outcome.log.runs[number + 1])]:
                outcome.fail(f"segment {number}: FLUSHED was not read back")
    check(outcome)


def cut_burst(img):
    """Shadow row words 0 to 15 of type X with the image's own data."""
    base = image.table_address(0, image.TAB_ROW, 0)
    beats = {addr: (data, strobe) for addr, data, strobe in img.writes
             if base <= addr < base + 8 * 16}
    return base, [beats[base + 8 * i] for i in range(16)]


@functools.lru_cache(maxsize=None)
def plan_short_reset(cycles):
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 40, stim.SEEDS["nominal"], 0.30)
    beat = source.beats[0]
    base, words = cut_burst(img)
    script = te.Script().start(img)

    # The reset falls among the beats of round 18, while window 1 decodes,
    # and 6 cycles into a 16-beat table burst. A beat and a table read
    # follow in its first cycle.
    script.until(close_of(source, 18) - 40).peek(bx.REG_STATUS).first_beat(beat)
    script.reset_in_burst(base, words, 6, cycles)
    script.table_read(base)
    script.load(img)
    script.until(START + 24 * PERIOD + 400).reg(bx.REG_CTRL, CTRL_ENABLE)
    script.finish()
    return te.Plan(f"short_reset_{cycles}", script, source.beats)


@pytest.mark.parametrize("cycles", [1, 2])
def test_short_reset(sims, cycles):
    outcome = sims.run(plan_short_reset(cycles))
    log = outcome.log
    if len(outcome.models) != 2 or len(log.resets) != 1:
        outcome.fail(f"{len(outcome.models)} reset segments, expected 2")
        check(outcome)
    reset, run = log.resets[0], log.runs[1]
    if run - reset != cycles:
        outcome.fail(f"reset from cycle {reset} to {run}, expected {cycles} cycles")
    if not outcome.models[-1].records:
        outcome.fail("no record after the reset")

    # a window in decode, beats arriving and the burst unanswered at the reset
    status = [e for e in log.logged if e[1] == bx.REG_STATUS and e[0] < reset][-1]
    if not status[2] & top_random.STATUS_BUSY or reset - status[0] > 40:
        outcome.fail(f"STATUS read {status[2]:08x} in cycle {status[0]}, expected BUSY "
                     f"shortly before the reset in cycle {reset}")
    if not [b for b in log.beats if reset - 4 <= b[0] < reset]:
        outcome.fail(f"no beat in the 4 cycles before the reset in cycle {reset}")
    if [b for b in log.table_writes if reset - 24 <= b.cycle < reset]:
        outcome.fail("the cut table burst was answered before the reset")

    seen = first_cycle_transfers(log, run)
    for port in ("stream beat", "AXI4 read"):
        if len(seen[port]) != 1:
            outcome.fail(f"{len(seen[port])} {port} transfers in cycle {run}, the first "
                         f"after the reset, expected 1")
    if not [e for e in outcome.models[1].events if e[0] == run and e[1] == "FLUSHED"]:
        outcome.fail(f"the model counted no FLUSHED beat in cycle {run}")
    check(outcome)


# =============================================================================
# Soak, TOL_LONG=1
# =============================================================================

@functools.lru_cache(maxsize=None)
def plan_soak_throughput():
    rounds = 2000
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", rounds, stim.SEEDS["stats"], 0.30)
    script = te.Script().start(img)
    for r in range(100, rounds, 100):
        script.until(START + r * PERIOD).peek(bx.REG_STATUS)
    script.finish()
    return te.Plan("soak_2000", script, source.beats)


@pytest.mark.skipif(not LONG, reason="soak run of 2,000 rounds, set TOL_LONG=1")
def test_soak_throughput(sims):
    outcome = sims.run(plan_soak_throughput(), latency_limit=BOUND)
    if outcome.log.done and counters(outcome)["OVERFLOW"]:
        outcome.fail(f"{counters(outcome)['OVERFLOW']} rounds overflowed")
    te.check_latency_max(outcome)
    check(outcome)
