# =============================================================================
# test_top_control.py : table reads beside a swap, a drain after a drain
# =============================================================================
"""Top-level tests of two control cases of tol_top.

Reads of the active table copy while a swap is pending (sections 9.3 and
9.5): a beat that waits while the swap is performed returns the word of
either copy, so every beat is checked against the two images the host
wrote. A DRAIN accepted in the cycle after the last beat of a drain's final
record, or a few cycles later, starts a new drain (sections 5.3, 8.1 and
8.2). Records and the final register reads are compared with the block
model, and the cycles in which the requests really met are taken from the
port log, so a case that did not meet as planned fails.
"""

import copy
import functools
import os
import sys

import pytest

import topenv as te
import vsim
from topenv import CTRL_DRAIN, CTRL_ENABLE, CTRL_SWAP, OKAY
from tolmodel import bitexact as bx
from tolmodel import compiler, image, stim

CODE = "toric8"
SMALL = compiler.Params.small()
SMALL_TOP = dict(N_MAX=8, M_MAX=8, W_MAX=3, G_MAX=4, K_MAX=4, NCP=1, MSG_WORDS=64)
FULL = compiler.Params()

STATUS_SWAP_PENDING = 1 << 1
STATUS_DRAIN_PENDING = 1 << 6
DRAIN_BIT = 1 << bx.IRQ_DRAIN


# =============================================================================
# Host commands
# =============================================================================

class ControlScript(te.Script):
    """Script with the commands J and O of tb_top."""

    def table_read_beside_read(self, table_addr, beats, register, table_after=0,
                               register_after=0):
        return self.add(f"J {table_after} {table_addr:05x} {beats} {register_after} "
                        f"{register:03x}", 16 + beats + max(table_after, register_after))

    def write_after_record(self, delay, addr, value):
        """Register write accepted delay cycles after the next record's last beat."""
        return self.add(f"O {delay} {addr:03x} {value & 0xFFFFFFFF:08x}", delay + 8)


# =============================================================================
# Builds and runs
# =============================================================================

def sizes_of(plan):
    return SMALL if plan.extra["size"] == "small" else FULL


def build(size):
    if size == "small":
        jobs = os.environ.get("TOL_BUILD_JOBS", "2")
        return vsim.build("tb_top", vsim.testbench_sources("tol_top", "tb_top"),
                          "control/small", params=SMALL_TOP, extra=["-j", jobs])
    return te.build_top_shared("control")


class Runs:
    """One batch per instance size, built on first use."""

    def __init__(self, plans):
        self.plans = plans
        self.batches = {}

    def batch(self, size):
        if size not in self.batches:
            plans = [p for p in self.plans if p.extra["size"] == size]
            self.batches[size] = te.Batch(build(size), plans)
        return self.batches[size]

    def run(self, plan, replay):
        """Simulate a plan and compare it with the model of its instance.

        ``replay`` is a topenv replay function, given the instance sizes.
        """
        log, seconds, problems = self.batch(plan.extra["size"]).submit(plan).result()
        compared = copy.copy(log)
        if plan.extra.get("own_table_reads"):
            compared.table_reads = []
        outcome = te.evaluate(plan.name, compared,
                              replay=functools.partial(replay, params=sizes_of(plan)))
        outcome.log = log
        outcome.sim_seconds = seconds
        outcome.failures[:0] = [f"{plan.name}: {problem}" for problem in problems]
        te.note(outcome.summary())
        return outcome

    def close(self):
        for batch in self.batches.values():
            batch.close()


@pytest.fixture(scope="module")
def runs(request):
    planned = Runs(te.selected_plans(request, sys.modules[__name__]))
    yield planned
    planned.close()


def check(outcome):
    te.save_summary(outcome)
    assert not outcome.failures, outcome.report(40)


def tables_for(params, w, c):
    return compiler.compile_pair(te.code_of(CODE), w=w, c=c, params=params)


def reads_in(log, span, addr):
    return [entry for entry in log.logged if entry[1] == addr and te.inside(entry[0], span)]


# =============================================================================
# Reads of the active copy while a swap is pending (sections 9.3, 9.5)
# =============================================================================
# Two images of one code and geometry alternate in the shadow. They differ
# only in words and bits that no window decodes: check map entries beyond M,
# logical masks beyond K, noise entries beyond N + M and bits [63:20] of
# column word 1 (OSD is off). So the records do not depend on the copy a
# window used, while a returned word shows the copy it came from. Every word
# of every table is written, because unwritten RAM words are unknown.
#
# Each case writes the SWAP while the window of its base round decodes, so
# the swap is performed once that window's readout has ended. With CAP 1
# every window runs one iteration, and its readout ends a fixed time after
# the close of its last round (about 300 cycles with this table). The reads
# are placed around that point, and one more round arrives there, because a
# read of the noise copy in use waits only behind the beats that use it.

READ_W, READ_C = 3, 1
READ_SIGMA = 0.30
READ_CAP = 1
READ_TABLES = (image.TAB_ROW, image.TAB_CMAP, image.TAB_GROUP, image.TAB_LAYER,
               image.TAB_MASK, image.TAB_NOISE, image.TAB_COL)
READ_BEATS = (1, 2, 3, 4)
READ_AFTER = (296, 299, 302, 305)
READ_SWAP_AFTER = 30
READ_EXTRA_AFTER = 298
READ_LEAD = 6
READ_CASE = 768
READ_INTERVAL = 192

# bits a read returns, sections 9.2 and 9.3
KEPT_BITS = {image.TAB_CMAP: 0x3F1F_3F1F_3F1F_3F1F,
             image.TAB_GROUP: 0x73F,
             image.TAB_LAYER: 0x3F0F_3F0F_3F0F_3F0F}

# noise entries of the two images beyond N + M, inside the clamp range
NOISE_PAD = (0x1111, 0x2222)


def padding(variant, select, ptype, index):
    """Word that image variant writes where the compiler writes none."""
    entries = {image.TAB_NOISE: NOISE_PAD[variant] + 16 * ptype + index,
               image.TAB_CMAP: 0x0102 + 0x0101 * variant + ptype,
               image.TAB_LAYER: 0x0201 + 0x0100 * variant + ptype}
    if select in entries:
        return entries[select] * 0x0001_0001_0001_0001
    if select == image.TAB_MASK:
        return (0xA5A5 << 48 if variant else 0x5A5A << 48) | ptype << 8 | index
    raise ValueError(f"the compiler left word {index} of table {select} type {ptype} "
                     f"unwritten, which no window may decode")


def variant_image(variant, tables, params):
    """Image of the code with every word written, in variant 0 or 1."""
    base = te.image_of(te.code_of(CODE), tables, READ_W, READ_C, READ_SIGMA,
                       extra=[(bx.REG_CFG_ITER, READ_CAP)])
    writes = []
    sizes = bx.Sizes.of(params)
    for ptype in (0, 1):
        for select in READ_TABLES:
            given = {a: (d, s) for a, d, s in base.writes
                     if (a >> 18) & 1 == ptype and (a >> 15) & 7 == select}
            for index in range(sizes.table_words(select)):
                addr = image.table_address(ptype, select, index)
                if addr in given:
                    data, strobe = given[addr]
                else:
                    data, strobe = padding(variant, select, ptype, index), 0xFF
                if select == image.TAB_COL and index % 2 and variant:
                    data |= (0x5A5A_5A5A_5A5 << 20) ^ (index << 24)
                writes.append((addr, data, strobe))
    crc = image.crc_of(writes)
    registers = [(a, crc if a == bx.REG_CRC_EXPECT else v) for a, v in base.registers]
    return te.Image(CODE, READ_W, READ_C, READ_SIGMA, writes, registers, crc)


def returned(select, word):
    return word & KEPT_BITS.get(select, (1 << 64) - 1)


def read_cases(params):
    """(table, type, beats, offset) of every case, at most the table's words."""
    sizes = bx.Sizes.of(params)
    cases = []
    for number, select in enumerate(READ_TABLES):
        for beats in READ_BEATS:
            if beats > sizes.table_words(select):
                continue
            for after in READ_AFTER:
                cases.append((select, (number + beats + after) % 2, beats, after))
    return cases


def read_stream(cases):
    """Beats of the lead rounds, then a base and an extra round per case.

    Returns the beats and the close cycle of each case's base round.
    """
    rounds = READ_LEAD + 2 * len(cases) + 2
    source = te.stream(CODE, rounds, stim.SEEDS["nominal"], READ_SIGMA)
    by_round = {}
    for beat, origin in zip(source.beats, source.origin):
        by_round.setdefault(origin["round"], []).append(beat)
    beats, closes = [], []
    for number in range(rounds):
        own = by_round[number]
        case, extra = divmod(number - READ_LEAD, 2)
        if number <= READ_LEAD:
            start = own[0].cycle
        elif extra and case < len(cases):
            start = closes[-1] + READ_EXTRA_AFTER
        else:
            start = closes[-1] + READ_CASE
        moved = te.shifted(own, start - own[0].cycle)
        beats += moved
        if number >= READ_LEAD and not extra:
            closes.append(moved[-1].cycle)
    return beats, closes


@functools.lru_cache(maxsize=None)
def plan_active_read_during_swap():
    tables = tables_for(SMALL, READ_W, READ_C)
    images = [variant_image(v, tables, SMALL) for v in (0, 1)]
    cases = read_cases(SMALL)
    beats, closes = read_stream(cases)

    script = ControlScript().reg(bx.REG_CFG_RATE, READ_INTERVAL | 8 << 16).start(images[0])
    for number, (select, ptype, count, after) in enumerate(cases):
        script.poll(bx.REG_CTRL, CTRL_SWAP, 0)
        script.stage(images[(number + 1) % 2])
        script.until(closes[number] + READ_SWAP_AFTER)
        script.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
        script.until(closes[number] + after)
        script.table_read_beside_read(image.table_address(ptype, select, 0, copy=1), count,
                                      bx.REG_STATUS)
    script.poll(bx.REG_CTRL, CTRL_SWAP, 0)
    script.finish()
    plan = te.Plan("control_active_read", script, beats)
    plan.extra.update(size="small", own_table_reads=True, cases=cases,
                      words=[{a: d for a, d, _ in img.writes} for img in images])
    return plan


def read_bursts(log):
    """Table reads grouped into bursts, in order: (address cycle, address, beats)."""
    bursts = []
    for read in log.table_reads:
        if bursts and bursts[-1][0] == read["cycle"] and not bursts[-1][2][-1]["last"]:
            bursts[-1][2].append(read)
        else:
            bursts.append((read["cycle"], read["addr"], [read]))
    return bursts


def test_active_read_during_swap(runs):
    """Reads of the active copy of every table while SWAP_PENDING reads 1."""
    plan = plan_active_read_during_swap()
    outcome = runs.run(plan, te.replay_with_budget)
    log = outcome.log
    words = plan.extra["words"]
    bursts = read_bursts(log)
    status_reads = [entry for entry in log.logged
                    if entry[1] == bx.REG_STATUS and entry[4] == "Q"]
    swaps = [w for w in log.reg_writes if w[1] == bx.REG_CTRL and w[2] & CTRL_SWAP]
    cases = plan.extra["cases"]
    if len(bursts) != len(cases) or len(status_reads) != len(cases) \
            or len(swaps) != len(cases) + 1:
        outcome.fail(f"{len(bursts)} table reads, {len(status_reads)} STATUS reads beside "
                     f"them and {len(swaps)} SWAP writes logged, expected {len(cases)}, "
                     f"{len(cases)} and {len(cases) + 1}")
    pending_kinds = set()
    for number, ((select, ptype, beats, _), (cycle, addr, seen), status, swap) in enumerate(
            zip(cases, bursts, status_reads, swaps[1:])):
        where = (f"read of {beats} beats of table {select} type {ptype} (active copy, "
                 f"address {addr:05x} in cycle {cycle})")
        if status[0] != cycle or status[3] != OKAY or not swap[0] < cycle:
            outcome.fail(f"{where}: STATUS read in cycle {status[0]} answered {status[3]} "
                         f"and SWAP written in cycle {swap[0]}, planned the read in the "
                         f"cycle of the table read and the SWAP before both")
            continue

        # a read after a completed swap returns the new active copy only
        pending = bool(status[2] & STATUS_SWAP_PENDING)
        copies = words if pending else [words[(number + 1) % 2]]
        if pending:
            pending_kinds.add(select)
        if len(seen) != beats:
            outcome.fail(f"{where}: {len(seen)} beats returned")
        for beat, read in enumerate(seen):
            shadow = image.table_address(ptype, select, beat)
            allowed = {returned(select, image_words[shadow]) for image_words in copies}
            if read["resp"] != OKAY or read["data"] not in allowed:
                outcome.fail(f"{where}, SWAP_PENDING {int(pending)}: beat {beat} returned "
                             f"{read['data']:016x} with response {read['resp']}, expected "
                             f"OKAY and " + " or ".join(f"{value:016x}"
                                                        for value in sorted(allowed)))
    for select in READ_TABLES if log.done else ():
        if select not in pending_kinds:
            outcome.fail(f"no read of table {select} found SWAP_PENDING set, the cases did "
                         f"not meet the swap as planned")
    if log.done and len(outcome.matched) < len(cases):
        outcome.fail(f"{len(outcome.matched)} records matched, fewer than the "
                     f"{len(cases)} swaps")
    check(outcome)


# =============================================================================
# DRAIN after the last beat of a drain's final record (sections 5.3, 8.1, 8.2)
# =============================================================================
# The ordinary windows of each case have left before the first DRAIN, so its
# final window commits the rounds after them. CAP 2 keeps every window well
# inside a round period, so the schedule of each case holds. One more round
# follows the request. The second DRAIN is accepted DELAY cycles after the
# last beat of the final record and must drain that round with a final
# window of its own. The full size, needed for W 4, simulates at about 120
# cycles a second, so it runs the delay of one cycle alone.

DRAIN_CASES = [("small", 2, 1, (1, 2, 12)), ("small", 3, 1, (1, 2, 12)),
               ("small", 3, 2, (1, 2, 12)), ("full", 4, 1, (1,)), ("full", 4, 3, (1,))]
DRAIN_CAP = 2
DRAIN_ROUNDS = 5
DRAIN_FIRST = 650
DRAIN_AFTER_LAST = 800
DRAIN_EXTRA_AFTER = 24
DRAIN_SETTLE = 800

# size: round period, cycles per case
DRAIN_TIMING = {"small": (640, 6600),
                "full":  (320, 4800)}


def ordinary_windows(rounds, w, c):
    return (rounds - w) // c + 1 if rounds >= w else 0


@functools.lru_cache(maxsize=None)
def plan_drain_after_final_record(size, w, c, delays):
    params = SMALL if size == "small" else FULL
    period, slot_cycles = DRAIN_TIMING[size]
    img = te.image_of(te.code_of(CODE), tables_for(params, w, c), w, c,
                      extra=[(bx.REG_CFG_ITER, DRAIN_CAP)])
    ordinary = ordinary_windows(DRAIN_ROUNDS, w, c)
    script = ControlScript().go()
    beats, cases = [], []
    for slot, delay in enumerate(delays):
        base = 100 + slot_cycles * slot
        script.until(base).reset(4)
        script.load(img)
        script.reg(bx.REG_IRQ_ENABLE, DRAIN_BIT).reg(bx.REG_CTRL, CTRL_ENABLE)
        source = te.stream(CODE, DRAIN_ROUNDS + 1, stim.SEEDS["nominal"] + slot,
                           start=base + DRAIN_FIRST, round_period=period)
        last_close = max(b.cycle for b, o in zip(source.beats, source.origin)
                         if o["round"] == DRAIN_ROUNDS - 1)
        drain_at = last_close + DRAIN_AFTER_LAST
        extra = [b for b, o in zip(source.beats, source.origin) if o["round"] == DRAIN_ROUNDS]
        beats += [b for b, o in zip(source.beats, source.origin) if o["round"] < DRAIN_ROUNDS]
        beats += te.shifted(extra, drain_at + DRAIN_EXTRA_AFTER - extra[0].cycle)

        script.until(drain_at).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
        script.write_after_record(delay, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
        script.peek(bx.REG_CTRL).peek(bx.REG_STATUS)

        # clear the first drain's interrupt so the second one shows
        script.reg(bx.REG_IRQ_STATUS, DRAIN_BIT)
        script.wait(DRAIN_SETTLE)
        script.peek(bx.REG_IRQ_STATUS)
        for addr in (bx.REG_CTRL, bx.REG_STATUS, bx.REG_WINDOWS, bx.REG_ROUNDS):
            script.read(addr)
        cases.append(delay)
    script.until(100 + slot_cycles * len(delays))
    plan = te.Plan(f"control_drain_w{w}c{c}", script, beats)
    plan.extra.update(size=size, cases=cases, ordinary=ordinary)
    return plan


def drain_cases():
    return [pytest.param(size, w, c, delays, id=f"{size}_w{w}c{c}")
            for size, w, c, delays in DRAIN_CASES]


@pytest.mark.parametrize("size,w,c,delays", drain_cases())
def test_drain_after_final_record(runs, size, w, c, delays):
    """A DRAIN accepted the given cycles after a drain's final record is a new drain."""
    plan = plan_drain_after_final_record(size, w, c, delays)
    outcome = runs.run(plan, te.observed_replay)
    log = outcome.log
    spans = te.segments(log)[-len(plan.extra["cases"]):]
    if len(spans) != len(plan.extra["cases"]):
        outcome.fail(f"{len(spans)} reset segments, expected {len(plan.extra['cases'])}")
    for span, delay in zip(spans, plan.extra["cases"]):
        records = [r for r in te.records_in(log, span) if r.complete]
        drains = [entry[0] for entry in log.reg_writes if te.inside(entry[0], span)
                  and entry[1] == bx.REG_CTRL and entry[2] & CTRL_DRAIN]
        where = f"W {w} C {c}, second DRAIN {delay} cycles after the final record"
        ordinary = plan.extra["ordinary"]
        if len(drains) != 2 or len(records) < ordinary + 1:
            outcome.fail(f"{where}: {len(drains)} DRAIN writes and {len(records)} records "
                         f"logged, expected 2 and at least {ordinary + 1}")
            continue
        first, second = drains
        before = [r for r in records if r.last < first]
        final = records[ordinary]
        heads = [te.header(r.beats) for r in records]
        if len(before) != ordinary or any(h["final"] for h in heads[:ordinary]) \
                or not heads[ordinary]["final"]:
            outcome.fail(f"{where}: {len(before)} records before the first DRAIN in cycle "
                         f"{first}, planned the {ordinary} ordinary windows, then the final "
                         f"one")
            continue
        extra = [b[0] for b in log.beats if te.inside(b[0], span)
                 and b[2] & 0xFFFF == DRAIN_ROUNDS]
        if not extra or not first < extra[0] or not extra[-1] < final.last:
            outcome.fail(f"{where}: the round after the first DRAIN (cycle {first}) was not "
                         f"sent before the final record left in cycle {final.last}")
            continue
        if second - final.last != delay:
            outcome.fail(f"{where}: second DRAIN accepted in cycle {second}, "
                         f"{second - final.last} cycles after the final record's last beat "
                         f"in cycle {final.last}, planned {delay}")
            continue

        # the second drain: pending, a final window of the one round, its interrupt
        ctrl, status = (reads_in(log, (second, span[1]), addr)[0] for addr in (
            bx.REG_CTRL, bx.REG_STATUS))
        seen = (f"CTRL {ctrl[2]:02x} in cycle {ctrl[0]}, STATUS {status[2]:08x} in cycle "
                f"{status[0]}")
        later = records[ordinary + 1:]
        if not ctrl[2] & CTRL_DRAIN or not status[2] & STATUS_DRAIN_PENDING:
            outcome.fail(f"{where}: {seen}, expected DRAIN and DRAIN_PENDING set")
        if len(later) != 1:
            outcome.fail(f"{where}: {len(later)} records after the first drain's final "
                         f"record, expected 1 final window of round {DRAIN_ROUNDS}")
            continue
        h = te.header(later[0].beats)
        if (h["final"], h["tag"], h["length"], h["commit"]) != (1, DRAIN_ROUNDS, 1, 1):
            outcome.fail(f"{where}: record after the second DRAIN is "
                         f"[{te.header_text(later[0].beats)}], expected the final window "
                         f"of round {DRAIN_ROUNDS} alone")
        clears = [entry[0] for entry in log.reg_writes if te.inside(entry[0], span)
                  and entry[1] == bx.REG_IRQ_STATUS]
        if not clears or not clears[0] < later[0].last:
            outcome.fail(f"{where}: the first drain's interrupt was not cleared before the "
                         f"second final record left in cycle {later[0].last}")
            continue
        irq = reads_in(log, (later[0].last, span[1]), bx.REG_IRQ_STATUS)
        if not irq or not irq[0][2] & DRAIN_BIT:
            outcome.fail(f"{where}: IRQ_STATUS after the record "
                         f"{'not read' if not irq else f'{irq[0][2]:05x}'}, expected DRAIN")
            continue
        rises = [at for at, level in log.irq if level and clears[0] < at <= irq[0][0]]
        if not rises or rises[0] < later[0].last:
            outcome.fail(f"{where}: o_irq rose in cycles {rises}, expected once the second "
                         f"final record had left in cycle {later[0].last}")
    check(outcome)
