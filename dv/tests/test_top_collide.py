# =============================================================================
# test_top_collide.py : requests that meet on one register, table or round
# =============================================================================
"""Top-level tests of requests that meet in one cycle or one cycle apart.

Each case places its requests from the host script and the beat list, then
takes the cycles in which they really met from the port log, so a case whose
requests did not meet as planned fails rather than passing on another timing.
Expected outcomes come from sections 4.2, 5.3, 8.3, 9.3, 9.5, 11.2 and 11.3 of
the interface specification and, where records are compared, from the block
model.
"""

import functools
import sys

import pytest

import topenv as te
from topenv import CTRL_ENABLE, CTRL_FLUSH, CTRL_DRAIN, CTRL_SWAP, OKAY, SLVERR
from tolmodel import bitexact as bx
from tolmodel import image, stim


def counter(name):
    return bx.REG_COUNTER0 + 4 * bx.FAULT[name]


FLUSHED = counter("FLUSHED")
FLUSHED_BIT = 1 << bx.FAULT["FLUSHED"]
ACTIVE_COPY = 1 << 19
INGEST_NO_IDLE = 8 | (3 << 4)
STATUS_TABLES_VALID = 1 << 0
STATUS_SWAP_PENDING = 1 << 1
STATUS_SWAP_REFUSED = 1 << 2
STATUS_NOISE_PENDING = 1 << 21
STATUS_REFUSAL = 7 << 3
STATUS_SWAP_FIELDS = (STATUS_TABLES_VALID | STATUS_SWAP_PENDING | STATUS_SWAP_REFUSED
                      | STATUS_REFUSAL | STATUS_NOISE_PENDING)
SWAP_DONE_BIT = 1 << bx.IRQ_SWAP_DONE

CODE = "toric8"
CODE_W, CODE_C = 4, 2


# =============================================================================
# Host commands of two requests at once
# =============================================================================

class PairScript(te.Script):
    """Script with the paired commands C, D and H of tb_top."""

    def read_beside_write(self, read_after, read_addr, write_after, write_addr, value,
                          strobe=0xF):
        return self.add(f"C {read_after} {read_addr:03x} {write_after} {write_addr:03x} "
                        f"{value & 0xFFFFFFFF:08x} {strobe:x}", 12 + max(read_after, write_after))

    def table_beside_write(self, table_after, table_addr, data, strobe, write_after,
                           write_addr, value):
        return self.add(f"D {table_after} {table_addr:05x} {data:016x} {strobe:02x} "
                        f"{write_after} {write_addr:03x} {value & 0xFFFFFFFF:08x}",
                        16 + max(table_after, write_after))

    def table_read_beside_write(self, read_after, read_addr, write_after, write_addr, data,
                                strobe=0xFF):
        return self.add(f"H {read_after} {read_addr:05x} {write_after} {write_addr:05x} "
                        f"{data:016x} {strobe:02x}", 16 + max(read_after, write_after))

    def table_write_any(self, addr, data, strobe=0xFF):
        """Table write whose response the test checks from the log."""
        return self.table_read_beside_write(0, addr, 0, addr, data, strobe)


# =============================================================================
# Fixtures and log helpers
# =============================================================================

@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected tests."""
    binary = te.build_top()
    plans = te.selected_plans(request, sys.modules[__name__])
    batch = te.Batch(binary, plans)
    yield batch
    batch.close()


def simulated(sims, plan):
    """Outcome of a plan, its log and problems, without the model comparison."""
    log, seconds, problems = sims.submit(plan).result()
    outcome = te.Outcome(plan.name, log, [])
    outcome.sim_seconds = seconds
    for problem in problems:
        outcome.fail(f"{plan.name}: {problem}")
    if log.done is None:
        outcome.fail(f"{plan.name}: the run did not finish")
    return outcome


def check(outcome):
    te.save_summary(outcome)
    assert not outcome.failures, outcome.report(60)


def in_span(entries, span):
    return [entry for entry in entries if te.inside(entry[0], span)]


def reads_in(log, span, addr):
    return [entry for entry in log.logged if entry[1] == addr and te.inside(entry[0], span)]


def writes_in(log, span, addr):
    return [entry for entry in log.reg_writes if entry[1] == addr and te.inside(entry[0], span)]


def bursts_in(log, span, addr=None):
    return [burst for burst in log.table_writes if te.inside(burst.cycle, span)
            and (addr is None or burst.addr == addr)]


def case_spans(log, count, outcome):
    """The last count reset segments, one a case.

    A script that starts with a reset leaves no segment before it, because
    the testbench's own reset ends in the same cycle.
    """
    spans = te.segments(log)
    if len(spans) < count:
        outcome.fail(f"{len(spans)} reset segments for {count} cases")
    return spans[-count:]


def malformed_beat(cycle):
    return stim.Beat(cycle, 0, stim.make_tuser(0, 2, 0), 0)


def merge(old, data, strobe):
    mask = sum(0xFF << (8 * byte) for byte in range(8) if (strobe >> byte) & 1)
    return (old & ~mask) | (data & mask)


def edge(points, what, outcome):
    """(last x flagged, first x not flagged) when the flags form one step.

    points are (x, flag) pairs. Returns None and records a failure when the
    flags sorted by x are not one run of set values followed by one run of
    clear values, each at least one point long.
    """
    ordered = sorted(points)
    flags = [flag for _, flag in ordered]
    step = next((i for i, flag in enumerate(flags) if not flag), len(flags))
    if any(flags[step:]) or step == 0 or step == len(flags):
        outcome.fail(f"{what}: flags over the sweep {ordered} are not set up to one "
                     f"point and clear after it")
        return None
    return ordered[step - 1][0], ordered[step][0]


# =============================================================================
# Register read beside a write of the same register (sections 8.1, 8.3, 11.3)
# =============================================================================

# name, address, setup writes, value before, value written, value after
REGISTER_CASES = [
    ("CRC_EXPECT", bx.REG_CRC_EXPECT, [(bx.REG_CRC_EXPECT, 0x12345678)], 0x12345678,
     0xAAAA5555, 0xAAAA5555),
    ("IRQ_ENABLE", bx.REG_IRQ_ENABLE, [(bx.REG_IRQ_ENABLE, 0x3)], 0x3, 0x24000, 0x24000),
    ("CFG_ITER", bx.REG_CFG_ITER, [], 24, 0xFFF30105, 0x30105),
    ("CFG_INGEST", bx.REG_CFG_INGEST, [], 8 | (3 << 4) | (256 << 8), 0x00020A46, 0x020A46),
    ("CTRL", bx.REG_CTRL, [], 0, CTRL_ENABLE, CTRL_ENABLE),
    ("COUNTER_FLUSHED", FLUSHED, [], 1, 0, 0),
    ("IRQ_STATUS", bx.REG_IRQ_STATUS, [], FLUSHED_BIT, FLUSHED_BIT, 0),
]
OFFSETS = (-1, 0, 1)
SETTLE = 16


@functools.lru_cache(maxsize=None)
def plan_register_read_beside_write():
    script = PairScript()
    cases = []

    # both requests offered in the first cycle after reset, which accepts them
    for name, addr, _, _, value, after in REGISTER_CASES[:3]:
        reset_value = bx.RW_REGISTERS[addr][1]
        script.reset(4).read_beside_write(0, addr, 0, addr, value).read(addr)
        cases.append((f"{name} after reset", addr, reset_value, after, 0))

    for name, addr, setup, before, value, after in REGISTER_CASES:
        for offset in OFFSETS:
            # the counter and IRQ_STATUS cases hold one FLUSHED event
            if addr in (FLUSHED, bx.REG_IRQ_STATUS):
                script.first_beat(malformed_beat(0))
            script.reset(4).wait(SETTLE)
            for setup_addr, setup_value in setup:
                script.reg(setup_addr, setup_value)
            script.read_beside_write(max(offset, 0), addr, max(-offset, 0), addr, value)
            script.read(addr)
            cases.append((name, addr, before, after, offset))
    plan = te.Plan("collide_registers", script)
    plan.extra["cases"] = cases
    return plan


def test_register_read_beside_write(sims):
    plan = plan_register_read_beside_write()
    outcome = simulated(sims, plan)
    log = outcome.log
    spans = case_spans(log, len(plan.extra["cases"]), outcome)
    for span, (name, addr, before, after, offset) in zip(spans, plan.extra["cases"]):
        reads = reads_in(log, span, addr)
        writes = writes_in(log, span, addr)
        if len(reads) != 2 or not writes:
            outcome.fail(f"{name} offset {offset}: {len(reads)} reads and {len(writes)} "
                         f"writes logged, expected 2 and at least 1")
            continue
        write_cycle, _, _, _, resp = writes[-1]
        read_cycle, _, value, read_resp, _ = reads[0]
        seen = read_cycle - write_cycle
        where = f"{name}, read in cycle {read_cycle}, write in cycle {write_cycle}"
        if seen != offset:
            outcome.fail(f"{where}: the requests met {seen} cycles apart, planned {offset}")
            continue
        if resp != OKAY or read_resp != OKAY:
            outcome.fail(f"{where}: write answered {resp}, read answered {read_resp}")
        expected = before if seen <= 0 else after
        if value != expected:
            outcome.fail(f"{where}: read {value:08x}, expected {expected:08x} (the value "
                         f"{'before' if seen <= 0 else 'after'} the write)")
        if reads[1][2] != after:
            outcome.fail(f"{where}: read {reads[1][2]:08x} after the write, expected "
                         f"{after:08x}")

    # the model sees the same transfers and applies a read before a write
    compared = te.evaluate(plan.name, log)
    outcome.failures += compared.failures
    check(outcome)


# =============================================================================
# Counter clear and W1C beside the event (sections 8.3, 11.3)
# =============================================================================
# Reads swept past one FLUSHED beat must see its count and IRQ bit from
# exactly four cycles after the beat (section 8.1). A read returns the value
# before the events of its own cycle, so the event is counted three cycles
# after the beat, and a clear in that cycle must keep it while a clear one
# cycle later removes it (section 8.3).

EVENT_SLOT = 160
EVENT_BEAT = 60
EVENT_SWEEP = range(-4, 14)
EVENT_SETTLE = 24
EVENT_KINDS = ("count_read", "status_read", "count_clear", "status_clear")
EVENT_READ_DELAY = 4


@functools.lru_cache(maxsize=None)
def plan_clear_beside_event():
    script = PairScript()
    beats, slots = [], []
    script.go()
    slot = 0
    for kind in EVENT_KINDS:
        for step in EVENT_SWEEP:
            base = 100 + EVENT_SLOT * slot
            script.until(base).reset(4)
            beats.append(malformed_beat(base + EVENT_BEAT))
            script.until(base + EVENT_BEAT + step)
            if kind == "count_read":
                script.read(FLUSHED)
            elif kind == "status_read":
                script.read(bx.REG_IRQ_STATUS)
            elif kind == "count_clear":
                script.reg(FLUSHED, 0).wait(EVENT_SETTLE).read(FLUSHED)
            else:
                script.reg(bx.REG_IRQ_STATUS, FLUSHED_BIT).wait(EVENT_SETTLE)
                script.read(bx.REG_IRQ_STATUS)
                script.reg(bx.REG_IRQ_ENABLE, FLUSHED_BIT).read(bx.REG_IRQ_STATUS)
            slots.append(kind)
            slot += 1
    script.until(100 + EVENT_SLOT * slot)
    plan = te.Plan("collide_events", script, beats)
    plan.extra["slots"] = slots
    return plan


def test_clear_beside_event(sims):
    plan = plan_clear_beside_event()
    outcome = simulated(sims, plan)
    log = outcome.log
    points = {kind: [] for kind in EVENT_KINDS}
    spans = [span for span in te.segments(log) if in_span(log.beats, span)]
    if len(spans) != len(plan.extra["slots"]):
        outcome.fail(f"{len(spans)} segments with a beat, {len(plan.extra['slots'])} planned")
    for span, kind in zip(spans, plan.extra["slots"]):
        beat = in_span(log.beats, span)[0][0]
        addr = FLUSHED if kind.startswith("count") else bx.REG_IRQ_STATUS
        reads = reads_in(log, span, addr)
        if not reads:
            outcome.fail(f"{kind} slot at beat cycle {beat}: no read logged")
            continue
        if kind.endswith("read"):
            points[kind].append((reads[0][0] - beat, int(reads[0][2] != 0)))
            continue
        writes = writes_in(log, span, FLUSHED if kind == "count_clear" else bx.REG_IRQ_STATUS)
        if not writes:
            outcome.fail(f"{kind} slot at beat cycle {beat}: no write logged")
            continue
        # flag: the event survived the clear
        points[kind].append((writes[0][0] - beat, int(reads[0][2] != 0)))
        if kind == "count_clear" and reads[0][2] not in (0, 1):
            outcome.fail(f"count clear {writes[0][0] - beat} cycles after the beat left "
                         f"{reads[0][2]}, expected 0 or 1")

    for read_kind, clear_kind, name in (("count_read", "count_clear", "FLUSHED counter"),
                                        ("status_read", "status_clear", "IRQ_STATUS bit")):
        # reads are flagged until the first one that sees the event
        visible = edge([(x, 1 - flag) for x, flag in points[read_kind]],
                       f"{name} reads after the beat", outcome)
        kept = edge(points[clear_kind], f"{name} clears after the beat", outcome)
        if visible is None or kept is None:
            continue
        blind, first_seen = visible
        last_kept, first_removed = kept
        te.note(f"{name}: reads see the beat from {first_seen} cycles after it (not at "
                f"{blind}), clears keep it up to {last_kept} cycles after it (not at "
                f"{first_removed})")
        if blind != first_seen - 1 or first_removed != last_kept + 1:
            outcome.fail(f"{name}: the sweep steps over a cycle at the edge (reads {blind} "
                         f"and {first_seen}, clears {last_kept} and {first_removed})")
        if first_seen != EVENT_READ_DELAY:
            outcome.fail(f"{name}: reads see the beat from {first_seen} cycles after it, "
                         f"section 8.1 gives {EVENT_READ_DELAY}")
        if last_kept != EVENT_READ_DELAY - 1:
            outcome.fail(f"{name}: a clear {last_kept} cycles after the beat is the last "
                         f"that keeps the event, but the event is counted "
                         f"{EVENT_READ_DELAY - 1} cycles after the beat, so a clear in that "
                         f"cycle must keep it while one a cycle later removes it (section "
                         f"8.3)")
        if not any(x < last_kept for x, _ in points[clear_kind]):
            outcome.fail(f"{name}: the sweep has no clear before {last_kept} cycles after "
                         f"the beat")
    te.check_irq_reads(outcome)
    check(outcome)


# =============================================================================
# ENABLE and FLUSH beside input beats (sections 4.2, 8.3, 11.2)
# =============================================================================
# Beats of type 2 are counted MALFORMED inside a stream and FLUSHED outside
# one, and have no other effect, so the two counters tell on which side of
# the CTRL write each beat fell.

LEVEL_STEPS = [
    ("ENABLE rises", CTRL_ENABLE, False),
    ("FLUSH rises", CTRL_ENABLE | CTRL_FLUSH, True),
    ("FLUSH falls", CTRL_ENABLE, False),
    ("ENABLE falls", 0, True),
]
LEVEL_AT = 1500
LEVEL_GAP = 600
LEVEL_RUN = range(-4, 5)


@functools.lru_cache(maxsize=None)
def plan_levels_beside_beats():
    img = te.make_image(CODE, CODE_W, CODE_C)
    script = PairScript().load(img)
    script.reg(bx.REG_CTRL, 0).go()
    beats = []
    for step, (_, ctrl, _) in enumerate(LEVEL_STEPS):
        at = LEVEL_AT + LEVEL_GAP * step
        beats += [malformed_beat(at + k) for k in LEVEL_RUN]
        script.until(at).reg(bx.REG_CTRL, ctrl)
        script.wait(40)
        script.read(FLUSHED).read(counter("MALFORMED"))
        script.reg(FLUSHED, 0).reg(counter("MALFORMED"), 0)
    script.read(bx.REG_ROUNDS)
    plan = te.Plan("collide_levels", script, beats)
    return plan


def test_levels_beside_beats(sims):
    plan = plan_levels_beside_beats()
    outcome = simulated(sims, plan)
    log = outcome.log
    ctrl_writes = [w for w in log.reg_writes if w[1] == bx.REG_CTRL]
    steps = ctrl_writes[-len(LEVEL_STEPS):]
    flushed = [entry[2] for entry in log.logged if entry[1] == FLUSHED]
    malformed = [entry[2] for entry in log.logged if entry[1] == counter("MALFORMED")]
    if len(steps) != len(LEVEL_STEPS) or len(flushed) != len(LEVEL_STEPS) \
            or len(malformed) != len(LEVEL_STEPS):
        outcome.fail(f"{len(steps)} CTRL writes and {len(flushed)} counter reads logged")
    for index, ((name, _, stream_before), write) in enumerate(zip(LEVEL_STEPS, steps)):
        at = write[0]
        group = [beat[0] for beat in log.beats
                 if abs(beat[0] - at) <= max(LEVEL_RUN) + 8]
        for needed in (at - 1, at, at + 1):
            if needed not in group:
                outcome.fail(f"{name}: no beat in cycle {needed} beside the CTRL write in "
                             f"cycle {at}")
        before = sum(1 for cycle in group if cycle <= at)
        after = len(group) - before
        want_flushed = after if stream_before else before
        want_malformed = before if stream_before else after
        if index < len(flushed) and (flushed[index], malformed[index]) != (
                want_flushed, want_malformed):
            outcome.fail(f"{name}: CTRL written in cycle {at}, beats in cycles "
                         f"{group[0]}..{group[-1]}; FLUSHED {flushed[index]} and MALFORMED "
                         f"{malformed[index]}, expected {want_flushed} and {want_malformed} "
                         f"(the write applies from the next cycle)")
    rounds = [entry[2] for entry in log.logged if entry[1] == bx.REG_ROUNDS]
    if rounds != [0]:
        outcome.fail(f"ROUNDS read {rounds}, expected [0]: malformed beats open no round")
    compared = te.evaluate(plan.name, log)
    outcome.failures += compared.failures
    check(outcome)


# =============================================================================
# Table write beside the swap request (sections 9.3, 9.5, 11.3)
# =============================================================================
# The first round of a stream is left open with the IDLE timeout off, so an
# accepted swap stays pending until the round is closed by its last beats.
# The shadow write lands on an unused row position, which no window reads.

SWAP_SLOT = 5000
SWAP_OPEN = 1600
SWAP_CLOSE = 4000
SWAP_TARGET = image.table_address(0, image.TAB_ROW, 2 * 31)
SWAP_DATA = 0x0000_0123_4567_83FF
SWAP_PLAN = [(-1, 0, 2), (0, 0, 1), (1, 0, 0)]
PROBE_TARGET = image.table_address(0, image.TAB_ROW, 2 * 31 + 1)


def swap_round(tag, at):
    source = te.stream(CODE, 1, stim.SEEDS["small"], start=0)
    return [stim.Beat(at + i, b.tdata, (b.tuser & ~0xFFFF) | tag, b.tlast)
            for i, b in enumerate(source.beats)]


@functools.lru_cache(maxsize=None)
def plan_table_write_beside_swap():
    img = te.make_image(CODE, CODE_W, CODE_C)
    old_word = dict((a, d) for a, d, _ in img.writes)[SWAP_TARGET]
    script = PairScript().go()
    beats = []
    cases = []
    for slot, (planned, table_after, write_after) in enumerate(SWAP_PLAN):
        base = 200 + SWAP_SLOT * slot
        script.until(base).reset(4)
        script.load(img)
        script.reg(bx.REG_CFG_INGEST, INGEST_NO_IDLE).reg(bx.REG_CTRL, CTRL_ENABLE)
        round_beats = swap_round(0x40 + slot, base + SWAP_OPEN)
        beats += round_beats[:2]
        script.until(base + SWAP_OPEN + 20)

        # the whole table set again, with the beat counted in CRC_EXPECT
        # unless section 11.3 puts it after the request
        extra = [] if planned > 0 else [(SWAP_TARGET, SWAP_DATA, 0xFF)]
        crc = image.crc_of(img.writes + extra)
        script.stage(te.Image(img.code, img.w, img.c, img.sigma, img.writes,
                              [(a, crc if a == bx.REG_CRC_EXPECT else v)
                               for a, v in img.registers], crc))
        script.table_beside_write(table_after, SWAP_TARGET, SWAP_DATA, 0xFF, write_after,
                                  bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
        script.wait(8)
        for addr in (bx.REG_STATUS, bx.REG_CTRL, counter("TABLE_WRITE"), counter("CRC"),
                     counter("SWAP_REFUSE")):
            script.read(addr)
        script.table_read(SWAP_TARGET | ACTIVE_COPY).table_read(SWAP_TARGET)
        script.table_write_any(PROBE_TARGET, 0x55)

        # the last beats close the round and complete an accepted swap
        beats += [stim.Beat(base + SWAP_CLOSE + i, b.tdata, b.tuser, b.tlast)
                  for i, b in enumerate(round_beats[2:])]
        script.until(base + SWAP_CLOSE + 40)
        script.poll(bx.REG_CTRL, CTRL_SWAP, 0)
        script.read(bx.REG_STATUS).read(bx.REG_IRQ_STATUS)
        script.table_write_any(PROBE_TARGET, 0xAA)
        cases.append(planned)
    script.until(200 + SWAP_SLOT * len(SWAP_PLAN))
    plan = te.Plan("collide_swap", script, beats)
    plan.extra.update(cases=cases, old_word=old_word)
    return plan


def test_table_write_beside_swap(sims):
    plan = plan_table_write_beside_swap()
    outcome = simulated(sims, plan)
    log = outcome.log
    old_word = plan.extra["old_word"]
    spans = case_spans(log, len(plan.extra["cases"]), outcome)
    seen_offsets = set()
    for span, planned in zip(spans, plan.extra["cases"]):
        swaps = [w for w in writes_in(log, span, bx.REG_CTRL) if w[2] & CTRL_SWAP]
        tested = [b for b in bursts_in(log, span, SWAP_TARGET) if len(b.beats) == 1]
        probes = bursts_in(log, span, PROBE_TARGET)
        opened = in_span(log.beats, span)
        if len(swaps) != 2 or len(tested) != 1 or len(probes) != 2 or len(opened) != 4:
            outcome.fail(f"segment at {span[0]}: {len(swaps)} swap writes, {len(tested)} "
                         f"single target beats, {len(probes)} probe writes, {len(opened)} "
                         f"beats; expected 2, 1, 2 and 4")
            continue
        swap_cycle = swaps[1][0]
        beat_cycle, _, _ = tested[0].beats[0]
        offset = beat_cycle - swap_cycle
        seen_offsets.add(offset)
        where = f"table beat in cycle {beat_cycle}, SWAP write in cycle {swap_cycle}"
        if offset != planned:
            outcome.fail(f"{where}: met {offset} cycles apart, planned {planned}")
            continue
        if not opened[1][0] < swap_cycle < opened[2][0] or not probes[0].cycle < opened[2][0]:
            outcome.fail(f"{where}: the round was not open across the requests")
            continue
        after_request = (swap_cycle, span[1])
        status, ctrl, table_write, crc_count, refuse = (
            reads_in(log, after_request, addr)[0][2] for addr in (
                bx.REG_STATUS, bx.REG_CTRL, counter("TABLE_WRITE"), counter("CRC"),
                counter("SWAP_REFUSE")))
        reads = [r for r in log.table_reads if te.inside(r["cycle"], after_request)]
        active_word = reads[0]["data"] if reads else None
        shadow_word = reads[1]["data"] if len(reads) > 1 else None
        response = tested[0].resp
        if offset <= 0 and response != OKAY:
            outcome.fail(f"{where}: beat up to the cycle of the request answered "
                         f"{response}, expected OKAY")
        if offset > 0 and response != SLVERR:
            outcome.fail(f"{where}: beat after the request answered {response}, expected "
                         f"SLVERR while the swap is pending")
        if offset <= 0:
            # the beat is in the shadow and the CRC, so the swap is accepted
            want = dict(status=STATUS_TABLES_VALID | STATUS_SWAP_PENDING
                        | STATUS_NOISE_PENDING, table_write=0, crc=0, refuse=0,
                        active=SWAP_DATA, probe=SLVERR)
        else:
            # the beat is in neither, CRC_EXPECT left it out
            want = dict(status=STATUS_TABLES_VALID | STATUS_SWAP_PENDING
                        | STATUS_NOISE_PENDING, table_write=1, crc=0, refuse=0,
                        active=old_word, probe=SLVERR)
        got = dict(status=status & STATUS_SWAP_FIELDS, table_write=table_write,
                   crc=crc_count, refuse=refuse, active=active_word, shadow=shadow_word,
                   probe=probes[0].resp)
        wrong = {key: (got[key], value) for key, value in want.items() if got[key] != value}
        if wrong:
            outcome.fail(f"{where}, beat answered {response}: (seen, expected) "
                         + ", ".join(f"{key} {seen_value if not isinstance(seen_value, int) else hex(seen_value)}"
                                     f"/{hex(value)}" for key, (seen_value, value) in wrong.items()))
        if bool(ctrl & CTRL_SWAP) != bool(want["status"] & STATUS_SWAP_PENDING):
            outcome.fail(f"{where}: CTRL.SWAP reads {ctrl >> 3 & 1} while STATUS reads "
                         f"{status:08x}")

        # after the round closed
        status_after = reads_in(log, span, bx.REG_STATUS)[-1][2]
        irq_after = reads_in(log, span, bx.REG_IRQ_STATUS)[-1][2]
        if status_after & (STATUS_SWAP_PENDING | STATUS_NOISE_PENDING):
            outcome.fail(f"{where}: STATUS {status_after:08x} after the round closed")
        if want["status"] & STATUS_SWAP_PENDING and not irq_after & SWAP_DONE_BIT:
            outcome.fail(f"{where}: SWAP_DONE not set after the round closed")
        if probes[1].resp != OKAY:
            outcome.fail(f"{where}: shadow write after the swap completed answered "
                         f"{probes[1].resp}, expected OKAY")
    for needed in (-1, 0, 1):
        if needed not in seen_offsets:
            outcome.fail(f"no case with the table beat {needed} cycles from the SWAP write")
    check(outcome)


# =============================================================================
# AXI4 read and write of one word (sections 9.3, 11.3)
# =============================================================================

ORDER_WORD = image.table_address(0, image.TAB_ROW, 4)
ORDER_OLD = 0x1111_2222_3333_4444
ORDER_DATA = 0xAAAA_BBBB_CCCC_DDDD
ORDER_STROBE = 0x3C
ORDER_PLAN = range(-3, 4)


@functools.lru_cache(maxsize=None)
def plan_table_read_beside_write():
    script = PairScript()
    for step in ORDER_PLAN:
        script.reset(4)
        script.table_write(ORDER_WORD, ORDER_OLD, 0xFF, OKAY)
        script.table_read_beside_write(max(step, 0), ORDER_WORD, max(-step, 0), ORDER_WORD,
                                       ORDER_DATA, ORDER_STROBE)
        script.table_read(ORDER_WORD)
    return te.Plan("collide_table_order", script)


def test_table_read_beside_write(sims):
    plan = plan_table_read_beside_write()
    outcome = simulated(sims, plan)
    log = outcome.log
    new = merge(ORDER_OLD, ORDER_DATA, ORDER_STROBE)
    met = set()
    for span in case_spans(log, len(ORDER_PLAN), outcome):
        writes = bursts_in(log, span, ORDER_WORD)
        reads = [r for r in log.table_reads if te.inside(r["cycle"], span)]
        if len(writes) != 2 or len(reads) != 2:
            outcome.fail(f"segment at {span[0]}: {len(writes)} writes and {len(reads)} "
                         f"reads, expected 2 and 2")
            continue
        beat_cycle = writes[1].beats[0][0]
        offset = reads[0]["cycle"] - beat_cycle
        met.add(offset)
        if writes[1].resp != OKAY or reads[0]["resp"] != OKAY:
            outcome.fail(f"read {offset} cycles from the write beat: responses "
                         f"{writes[1].resp} and {reads[0]['resp']}")
        if reads[0]["data"] not in (ORDER_OLD, new):
            outcome.fail(f"read {offset} cycles from the write beat returned "
                         f"{reads[0]['data']:016x}, neither {ORDER_OLD:016x} nor {new:016x}")
        if reads[1]["data"] != new:
            outcome.fail(f"read after both returned {reads[1]['data']:016x}, expected "
                         f"{new:016x}")
        te.note(f"AXI4 read {offset} cycles from the write beat of its word returned the "
                f"{'new' if reads[0]['data'] == new else 'old'} value")
    for needed in (-1, 0, 1):
        if needed not in met:
            outcome.fail(f"no read {needed} cycles from the write beat of its word")
    check(outcome)


# =============================================================================
# Drain beside the beat that opens a round (sections 4.3, 5.3, 11.3)
# =============================================================================
# The second beat of a round confirms its tag and creates the round. A beat
# accepted in the cycle of the CTRL write is not after the request, so from
# that cycle on the new round is the drain point, the drain closes it and its
# last two beats arrive late. One cycle earlier only the held beat precedes
# the request, and the round opens after the drain point with every beat.

DRAIN_ROUND = 6
DRAIN_ROUNDS = 12


@functools.lru_cache(maxsize=None)
def plan_drain_beside_round(offset):
    img = te.make_image(CODE, CODE_W, CODE_C)
    source = te.stream(CODE, DRAIN_ROUNDS, stim.SEEDS["nominal"], 0.30)
    confirm = source.beats[4 * DRAIN_ROUND + 1].cycle
    script = PairScript().start(img)
    script.until(confirm + offset).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
    script.finish()
    plan = te.Plan(f"collide_drain_{offset + 1}", script, source.beats)
    plan.extra.update(confirm=confirm, offset=offset)
    return plan


@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_drain_beside_round(sims, offset):
    plan = plan_drain_beside_round(offset)
    outcome = sims.run(plan)
    log = outcome.log
    drains = [w for w in log.reg_writes if w[1] == bx.REG_CTRL and w[2] & CTRL_DRAIN]
    round_beats = [b for b in log.beats if b[2] & 0xFFFF == DRAIN_ROUND]
    if len(drains) < 1 or len(round_beats) != 4:
        outcome.fail(f"{len(drains)} drain writes and {len(round_beats)} beats of round "
                     f"{DRAIN_ROUND} logged")
        check(outcome)
        return
    request = drains[0][0]
    confirm = round_beats[1][0]
    seen = request - confirm
    if seen != offset:
        outcome.fail(f"drain written in cycle {request}, confirming beat in cycle {confirm}: "
                     f"{seen} cycles apart, planned {offset}")
    created_before = confirm <= request
    finals = [te.header(r.beats) for r in te.records_in(log, te.segments(log)[0])
              if r.complete]
    finals = [h for h in finals if h["final"]]
    if not finals:
        outcome.fail("no final window record")
    else:
        last_tag = finals[0]["tag"] + finals[0]["length"] - 1
        want = DRAIN_ROUND if created_before else DRAIN_ROUND - 1
        if last_tag != want:
            outcome.fail(f"drain in cycle {request}, round {DRAIN_ROUND} confirmed in cycle "
                         f"{confirm}: the final window ends at tag {last_tag}, expected "
                         f"{want}")
    # beats of the closed round accepted after the request arrive late
    late = outcome.last_read(counter("LATE"))
    want_late = sum(1 for b in round_beats if b[0] > request) if created_before else 0
    if late != want_late:
        outcome.fail(f"LATE reads {late}, expected {want_late}: the drain closes round "
                     f"{DRAIN_ROUND} only when it was created before the request, and "
                     f"then its beats after cycle {request} are late")
    check(outcome)


# =============================================================================
# CRC_CLEAR beside a table beat (sections 8.2, 9.4)
# =============================================================================
# Section 9.4 counts every OKAY beat since the last CRC_CLEAR, and a beat in
# the clear's own cycle is written but is not in the CRC (section 11.3). The
# word is read back to show the write.

CRC_FIRST = image.table_address(0, image.TAB_ROW, 8)
CRC_BEAT = image.table_address(0, image.TAB_ROW, 9)
CRC_PLAN = [(-1, 0, 2), (0, 0, 1), (1, 0, 0)]


@functools.lru_cache(maxsize=None)
def plan_crc_clear_beside_table_write():
    script = PairScript()
    for _, table_after, write_after in CRC_PLAN:
        script.reset(4)
        script.table_write(CRC_FIRST, 0x0F0F_0F0F_0F0F_0F0F, 0xFF, OKAY)
        script.table_beside_write(table_after, CRC_BEAT, 0x1234_5678_9ABC_DEF0, 0xFF,
                                  write_after, bx.REG_CTRL, te.CTRL_CRC_CLEAR)
        script.wait(8).read(bx.REG_CRC_VALUE)
        script.table_read(CRC_BEAT)
    return te.Plan("collide_crc_clear", script)


def test_crc_clear_beside_table_write(sims):
    plan = plan_crc_clear_beside_table_write()
    outcome = simulated(sims, plan)
    log = outcome.log
    beat = [(CRC_BEAT, 0x1234_5678_9ABC_DEF0, 0xFF)]
    first = [(CRC_FIRST, 0x0F0F_0F0F_0F0F_0F0F, 0xFF)]
    met = set()
    for span, (planned, _, _) in zip(case_spans(log, len(CRC_PLAN), outcome), CRC_PLAN):
        tested = bursts_in(log, span, CRC_BEAT)
        clears = writes_in(log, span, bx.REG_CTRL)
        values = reads_in(log, span, bx.REG_CRC_VALUE)
        if len(tested) != 1 or len(clears) != 1 or len(values) != 1:
            outcome.fail(f"segment at {span[0]}: {len(tested)} beats, {len(clears)} clears "
                         f"and {len(values)} CRC reads logged, expected one each")
            continue
        offset = tested[0].beats[0][0] - clears[0][0]
        met.add(offset)
        value = values[0][2]
        where = f"table beat {offset} cycles from the CRC_CLEAR write"
        if offset != planned:
            outcome.fail(f"{where}, planned {planned}")
        if tested[0].resp != OKAY:
            outcome.fail(f"{where}: answered {tested[0].resp}, expected OKAY")
        want = image.crc_of(beat if offset > 0 else [])
        if value != want:
            outcome.fail(f"{where}: CRC_VALUE {value:08x}, expected {want:08x} (the beat "
                         f"alone gives {image.crc_of(beat):08x}, both beats "
                         f"{image.crc_of(first + beat):08x})")
        words = [r["data"] for r in log.table_reads if te.inside(r["cycle"], span)]
        if words != [beat[0][1]]:
            outcome.fail(f"{where}: the word reads back as {[hex(w) for w in words]}, "
                         f"expected {beat[0][1]:#x}")
    for needed in (-1, 0, 1):
        if needed not in met:
            outcome.fail(f"no table beat {needed} cycles from the CRC_CLEAR write")
    check(outcome)


# =============================================================================
# Swap request beside the start of a window (sections 5.2, 9.5, 11.3)
# =============================================================================
# The staged configuration differs from the active one only in C, which each
# record carries, so the record of the window under test shows on which side
# of the swap it was decoded. Section 9.5 places the swap from C_k, the cycle
# of the beat that closes the window's last round, and O_(k-1), the first
# cycle in which the previous record offers its first beat. Each load state
# has requests at its limit and one cycle past it, and the model is held back
# to the side that the rule gives.

SWAP_OLD_C, SWAP_NEW_C = 2, 1
START_SLOT = 4200
START_OPEN = 1300
START_CAP = 4
START_LIMIT_CLOSE = 20
START_LIMIT_OFFER = te.swap_before_offer(te.code_of(CODE).n, te.code_of(CODE).k)

# output backpressure of the stalled state from C_k
START_STALLS = [(57, 0), (95, 100), (125, 0)]

# round start times, window under test and its last round
START_LOADS = {
    "idle": ([320 * r for r in range(6)], 0, 3),
    "queued": ([215 * r for r in range(8)], 1, 5),
    "close_last": ([215 * r for r in range(4)] + [903, 1118, 1290, 1505], 1, 5),
    "stalled": ([100 * r for r in range(4)] + [400, 500, 1300, 1400, 1700, 1800], 2, 7),
}

# requests from C_k: the idle window's limit is C_k + 20, the queued window's
# O_(k-1) - 7 (K 2, N 8), which is C_k + 56 here, and with the last round
# closed 20 cycles before the previous record C_k + 20 again. The stalled
# window waits for the record before the previous one, and the previous
# record is held offered for 30 cycles, so its limit from the offer is
# C_k + 97.
START_PARTS = [
    [("idle", offset) for offset in (0, 10, 19, 20, 21, 22)],
    [("queued", offset) for offset in (30, 55, 56, 57)]
    + [("close_last", offset) for offset in (19, 20, 21)],
    [("stalled", offset) for offset in (96, 97, 98, 99)],
]


def start_limit(close, offer):
    """Last cycle of a SWAP write that reaches the window (section 9.5)."""
    limit = close + START_LIMIT_CLOSE
    return limit if offer is None else max(limit, offer - START_LIMIT_OFFER)


class HeldWindowModel(te.TopModel):
    """Block model that holds chosen windows until enough swaps were accepted.

    hold maps (stream, window) to the number of accepted swaps since reset
    that must precede the window's start.
    """

    def __init__(self, hold, **options):
        self.hold = hold
        super().__init__(**options)

    def _next_window(self):
        stream = self.stream
        needed = self.hold.get((stream.number, stream.window))
        if needed is not None and self.table_epoch < needed:
            return None
        return super()._next_window()


def held_replay(holds):
    """replay() for te.evaluate() with the holds of each segment by its start."""
    def replay(log, span, timed=False, **hooks):
        model = HeldWindowModel(holds.get(span[0], {}), timed=timed, **hooks)
        model.run(te.transactions(log, span))
        end = span[1] if span[1] is not None else log.done["cycle"]
        model.finish(max(model.now, end - 1))
        return model, {}
    return replay


@functools.lru_cache(maxsize=None)
def plan_swap_beside_window_start(part):
    # a low cap keeps every record inside its slot
    old = te.make_image(CODE, CODE_W, SWAP_OLD_C, extra=[(bx.REG_CFG_ITER, START_CAP)])
    new = te.make_image(CODE, CODE_W, SWAP_NEW_C, extra=[(bx.REG_CFG_ITER, START_CAP)])
    script = PairScript().go()
    beats = []
    for slot, (load, offset) in enumerate(START_PARTS[part]):
        times, _, last = START_LOADS[load]
        base = 200 + START_SLOT * slot
        script.until(base).reset(4)
        script.backpressure(100 if load == "stalled" else 0)
        script.load(old).stage(new).reg(bx.REG_CTRL, CTRL_ENABLE)

        # one data set for the states whose limit follows a decode time
        seed = stim.SEEDS["timing"] + (slot if load == "idle" else 0)
        source = te.stream(CODE, len(times), seed, 0.30, start=0)
        for number, at in enumerate(times):
            for i, beat in enumerate(source.beats[4 * number:4 * number + 4]):
                beats.append(stim.Beat(base + START_OPEN + at + i, beat.tdata, beat.tuser,
                                       beat.tlast))
        close = base + START_OPEN + times[last] + 3

        # the stalled state lets the first record go, then holds the second
        if load == "stalled":
            for at, percent in START_STALLS:
                script.backpressure_at(close + at, percent)
        script.until(close + offset).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
        script.until(base + START_SLOT - 100)
        for addr in (bx.REG_CTRL, bx.REG_STATUS, bx.REG_WINDOWS):
            script.read(addr)
    script.until(200 + START_SLOT * len(START_PARTS[part]))
    plan = te.Plan(f"collide_swap_start_{part}", script, beats)
    plan.extra["cases"] = START_PARTS[part]
    return plan


@pytest.mark.parametrize("part", range(len(START_PARTS)))
def test_swap_beside_window_start(sims, part):
    plan = plan_swap_beside_window_start(part)
    outcome = simulated(sims, plan)
    log = outcome.log
    holds = {}
    from_limit = {}
    spans = case_spans(log, len(plan.extra["cases"]), outcome)
    for span, (load, planned) in zip(spans, plan.extra["cases"]):
        times, window, last = START_LOADS[load]
        swaps = [w for w in writes_in(log, span, bx.REG_CTRL) if w[2] & CTRL_SWAP]
        stream_beats = in_span(log.beats, span)
        records = [r for r in te.records_in(log, span) if r.complete]
        offers = [cycle for cycle in log.offers if te.inside(cycle, span)]
        if len(swaps) != 2 or len(stream_beats) != 4 * len(times) \
                or len(records) <= window or len(offers) != len(records):
            outcome.fail(f"{load} segment at {span[0]}: {len(swaps)} swap writes, "
                         f"{len(stream_beats)} beats, {len(records)} records and "
                         f"{len(offers)} first beats offered, expected 2, {4 * len(times)}, "
                         f"more than {window} and one offer a record")
            continue
        request = swaps[1][0]
        closes = {b[2] & 0xFFFF: b[0] for b in stream_beats if b[3]}
        close = closes[last]
        offset = request - close
        if offset != planned:
            outcome.fail(f"{load} segment at {span[0]}: request {offset} cycles from the "
                         f"close of window {window}, planned {planned}")
        offer = offers[window - 1] if window else None
        limit = start_limit(close, offer)
        reaches = request <= limit
        from_limit.setdefault(load, set()).add(request - limit)
        where = (f"{load}: SWAP written in cycle {request}, {offset} cycles after the beat "
                 f"closing the last round of window {window} (cycle {close})"
                 + (f", record {window - 1} offered from cycle {offer}" if window else "")
                 + f", limit {limit}")

        # every window before the one under test is old, every window after it new
        heads = [te.header(r.beats) for r in records]
        commits = [h["commit"] for h in heads]
        want = [SWAP_OLD_C] * window + [SWAP_NEW_C if reaches else SWAP_OLD_C]
        want += [SWAP_NEW_C] * (len(commits) - len(want))
        if commits != want:
            outcome.fail(f"{where}: the windows commit {commits}, expected {want} (section "
                         f"9.5 puts window {window} {'after' if reaches else 'before'} the "
                         f"swap)")
        if reaches:
            holds[span[0]] = {(0, window): 2}
    te.note(f"{plan.name}: requests from the limit by load state "
            f"{ {load: sorted(seen) for load, seen in from_limit.items()} }")
    for load, seen in from_limit.items():
        if not {0, 1} <= seen:
            outcome.fail(f"{load}: no request at the limit and one cycle after it, requests "
                         f"at {sorted(seen)} from it")

    compared = te.evaluate(plan.name, log, replay=held_replay(holds))
    outcome.failures += compared.failures
    check(outcome)


# =============================================================================
# Drain and flush (sections 5.3, 8.1, 8.2, 11.2, 11.3)
# =============================================================================
# Two writes of CTRL cannot be accepted one cycle apart by this host, so the
# drain meets the flush in one write, and a flush follows a pending drain.
# After each of them, and again once the stream runs, CTRL, STATUS and
# IRQ_STATUS are read: a drain that was cancelled or had no effect leaves
# DRAIN_PENDING and the DRAIN bit clear. The last drain completes, and every
# IRQ_STATUS read from its request on sees the DRAIN bit with the WINDOW bit
# of its final record, which was cleared before.

FLUSH_ROUNDS = 32
FLUSH_CAP = 8
FLUSH_SETTLE = 2000
DRAIN_BIT = 1 << bx.IRQ_DRAIN
WINDOW_BIT = 1 << bx.IRQ_WINDOW
STATUS_DRAIN_PENDING = 1 << 6


@functools.lru_cache(maxsize=None)
def plan_drain_and_flush():
    img = te.make_image(CODE, CODE_W, CODE_C, extra=[(bx.REG_CFG_ITER, FLUSH_CAP)])
    source = te.stream(CODE, FLUSH_ROUNDS, stim.SEEDS["faults"], 0.30)

    def close(number):
        return source.beats[4 * number + 3].cycle

    script = PairScript().start(img)
    probes = []

    def probe(what, ctrl):
        script.read(bx.REG_CTRL).read(bx.REG_STATUS).read(bx.REG_IRQ_STATUS)
        probes.append((what, ctrl))

    # a flush while the final window of a drain decodes
    script.until(close(6) + 100).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
    script.until(close(6) + 150).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH)
    probe("flush after a drain", CTRL_ENABLE | CTRL_FLUSH)
    script.until(close(9) + 100).reg(bx.REG_CTRL, CTRL_ENABLE)
    script.wait(100)
    probe("stream after the cancelled drain", CTRL_ENABLE)

    # drain and flush in one write, then a drain during the flush
    script.until(close(19) + 100).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH | CTRL_DRAIN)
    probe("drain and flush in one write", CTRL_ENABLE | CTRL_FLUSH)
    script.until(close(20) + 100).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH | CTRL_DRAIN)
    probe("drain during the flush", CTRL_ENABLE | CTRL_FLUSH)
    script.until(close(22) + 100).reg(bx.REG_CTRL, CTRL_ENABLE)
    script.wait(100)
    probe("stream after the flush", CTRL_ENABLE)

    # a drain in the write that clears ENABLE
    script.until(close(28) + 100).reg(bx.REG_CTRL, CTRL_DRAIN)
    probe("drain clearing ENABLE", 0)
    script.until(close(29) + 100).reg(bx.REG_CTRL, CTRL_ENABLE)
    script.wait(100)
    probe("stream after the drain clearing ENABLE", CTRL_ENABLE)

    # the last drain, with the WINDOW bit of the earlier records cleared
    script.end_stream().wait(FLUSH_SETTLE)
    probe("end of the stream", CTRL_ENABLE)
    script.reg(bx.REG_IRQ_STATUS, WINDOW_BIT | DRAIN_BIT)
    script.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
    script.poll(bx.REG_IRQ_STATUS, DRAIN_BIT, DRAIN_BIT)
    script.finish(drain=False, settle=64)
    plan = te.Plan("collide_drain_flush", script, source.beats)
    plan.extra["probes"] = probes
    return plan


def test_drain_and_flush(sims):
    plan = plan_drain_and_flush()
    log, seconds, problems = sims.submit(plan).result()
    outcome = te.evaluate(plan.name, log, replay=te.observed_replay)
    outcome.sim_seconds = seconds
    outcome.failures[:0] = [f"{plan.name}: {problem}" for problem in problems]
    te.note(outcome.summary())

    # drains cancelled or without effect
    probes = plan.extra["probes"]
    reads = [outcome.reads(addr)[:len(probes)]
             for addr in (bx.REG_CTRL, bx.REG_STATUS, bx.REG_IRQ_STATUS)]
    if any(len(found) != len(probes) for found in reads):
        outcome.fail(f"{[len(found) for found in reads]} reads of CTRL, STATUS and "
                     f"IRQ_STATUS logged for {len(probes)} probes")
    for (what, want_ctrl), ctrl, status, irq in zip(probes, *reads):
        where = f"{what}, reads from cycle {ctrl[0]}"
        if ctrl[2] != want_ctrl:
            outcome.fail(f"{where}: CTRL {ctrl[2]:#x}, expected {want_ctrl:#x}")
        if status[2] & STATUS_DRAIN_PENDING:
            outcome.fail(f"{where}: STATUS.DRAIN_PENDING set, the drain must not be pending")
        if irq[2] & DRAIN_BIT:
            outcome.fail(f"{where}: IRQ bit DRAIN set, but no drain has completed")

    # the completed drain sets DRAIN with its final record's WINDOW bit
    records = [r for r in te.records_in(log, te.segments(log)[0]) if r.complete]
    finals = [r for r in records if te.header(r.beats)["final"]]
    clears = [w[0] for w in log.reg_writes if w[1] == bx.REG_IRQ_STATUS]
    if len(finals) != 1 or len(clears) != 1:
        outcome.fail(f"{len(finals)} final window records and {len(clears)} IRQ_STATUS "
                     f"writes, expected one each")
    else:
        last = finals[0].last
        polled = [r for r in log.reg_reads if r[1] == bx.REG_IRQ_STATUS and r[0] > clears[0]]
        mismatched = [r[0] for r in polled if bool(r[2] & DRAIN_BIT) != bool(r[2] & WINDOW_BIT)]
        early = [r[0] for r in polled if r[0] <= last and r[2] & DRAIN_BIT]
        late = [r[0] for r in polled if r[0] >= last + 2 and not r[2] & DRAIN_BIT]
        seen = [r[0] for r in polled if r[2] & DRAIN_BIT]
        te.note(f"final record's last beat in cycle {last}, DRAIN bit first read in cycle "
                f"{seen[0] if seen else None}")
        if mismatched:
            outcome.fail(f"IRQ_STATUS reads in cycles {mismatched[:5]} differ in DRAIN and "
                         f"WINDOW, which belong to the final record's last beat (cycle {last})")
        if early or late:
            outcome.fail(f"IRQ bit DRAIN read set in cycles {early[:5]} and clear in cycles "
                         f"{late[:5]}, the final record's last beat is in cycle {last} "
                         f"(section 8.1)")
        if not seen or seen[0] > last + 3:
            outcome.fail(f"IRQ bit DRAIN first read in cycle {seen[0] if seen else None}, "
                         f"the final record's last beat is in cycle {last}")
        if any(r.first > finals[0].first for r in records):
            outcome.fail("a record followed the final window's")
    streams = sorted({view.stream for _, _, _, view, _ in outcome.matched})
    if streams != [0, 1, 2, 3]:
        outcome.fail(f"records came from streams {streams}, expected 0 to 3")
    check(outcome)


# =============================================================================
# Table writes and reads while windows decode (sections 9.1, 9.3)
# =============================================================================
# The engines read the active copy, so a whole shadow image written while a
# window decodes changes no record until a swap, and the active copy takes no
# write at all.

STAGE_DURING_MIN = 16


@functools.lru_cache(maxsize=None)
def plan_tables_beside_windows():
    img = te.make_image(CODE, CODE_W, CODE_C)
    other = te.make_image(CODE, CODE_W, CODE_C, sigma=0.22)
    source = te.stream(CODE, 12, stim.SEEDS["stats"], 0.30)
    script = PairScript().start(img)
    for number in (3, 7):
        script.until(source.beats[4 * number + 3].cycle + 20)
        for address, data, strobe in other.writes:
            script.table(address, data ^ 0x5A5A, strobe)
        script.table_write(image.table_address(0, image.TAB_ROW, 0, copy=1), 0x1234, 0xFF,
                           SLVERR)
        script.table_write(image.table_address(1, image.TAB_NOISE, 1, copy=1), 0x1000, 0xFF,
                           SLVERR)
        for select in (image.TAB_ROW, image.TAB_GROUP, image.TAB_LAYER):
            script.table_read(image.table_address(number % 2, select, 0, copy=1))
    script.finish()
    return te.Plan("collide_tables_windows", script, source.beats)


def test_tables_beside_windows(sims):
    plan = plan_tables_beside_windows()
    outcome = sims.run(plan)
    log = outcome.log
    closes = {b[2] & 0xFFFF: b[0] for b in log.beats if b[3]}
    spans = []
    for record in te.records_in(log, te.segments(log)[0]):
        h = te.header(record.beats)
        last = closes.get(h["tag"] + h["length"] - 1)
        if last is not None and not h["final"]:
            spans.append((last, record.first))
    shadow = [cycle for burst in log.table_writes if not burst.addr & ACTIVE_COPY
              for cycle, _, _ in burst.beats]
    during = [cycle for cycle in shadow if any(a < cycle < b for a, b in spans)]
    te.note(f"{len(during)} of {len(shadow)} shadow beats accepted between the close of a "
            f"window's last round and its record")
    if len(during) < 2 * STAGE_DURING_MIN:
        outcome.fail(f"only {len(during)} shadow beats met a decoding window")
    check(outcome)


# =============================================================================
# Flush beside a record at the output (sections 7, 11.2)
# =============================================================================
# A first run without the flush gives the cycle O in which the first beat of
# one record is offered, which with the output always ready is also the cycle
# in which it is accepted. Runs that differ only in a later flush place it
# from three cycles before that beat to three after it, first with the
# output always ready, then with the output stalled from before O up to
# O + STALL, so that the sweep holds three cycles on each side of both the
# offer and the first accepted beat. The runs agree up to the flush, because
# the stall follows the script. Section 11.2 sends the record whole when it
# is offered no later than two cycles after the FLUSH write, and otherwise
# sends no record from that window on. A last run holds the record before it
# offered until its own window has finished, and flushes then.

RECORD_INDEX = 2
RECORD_ROUNDS = 8
RECORD_PERIOD = 320
RECORD_SETTLE = 1500
RECORD_STALL = 3
RECORD_OFFER_AFTER_FLUSH = 2
RECORD_READY = range(-3, 4)
RECORD_STALLED = range(-3, RECORD_STALL + 5)
RECORD_WAIT = 50


def record_plan(flush_at=None, stall_at=None, name="collide_record_base",
                stall=RECORD_STALL):
    img = te.make_image(CODE, CODE_W, CODE_C)
    source = te.stream(CODE, RECORD_ROUNDS, stim.SEEDS["small"], 0.30,
                       round_period=RECORD_PERIOD)
    script = PairScript().start(img)
    if stall_at is not None:
        script.backpressure_at(stall_at - 20, 100)
        script.backpressure_at(stall_at + stall + 1, 0)
    if flush_at is not None:
        script.until(flush_at).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH)
    script.end_stream().wait(RECORD_SETTLE)
    return te.Plan(name, script, source.beats)


@functools.lru_cache(maxsize=None)
def plan_flush_beside_record():
    return record_plan()


def test_flush_beside_record(sims):
    base = sims.run(plan_flush_beside_record())
    log = base.log
    records = te.records_in(log, te.segments(log)[0])
    if len(records) <= RECORD_INDEX or not all(r.complete for r in records) \
            or log.offers[:len(records)] != [r.first for r in records]:
        base.fail(f"the run without a flush left {len(records)} records, offered in cycles "
                  f"{log.offers}")
        check(base)
    target = records[RECORD_INDEX]
    offer = target.first - log.go

    # one run a flush cycle, all at once
    plans = {}
    for offset in RECORD_READY:
        plans[("ready", offset)] = record_plan(offer + offset,
                                               name=f"collide_record_ready_{offset + 3}")
    for offset in RECORD_STALLED:
        plans[("stalled", offset)] = record_plan(offer + offset, offer,
                                                 f"collide_record_stalled_{offset + 3}")

    # the record before it held offered until its window has finished
    earlier = records[RECORD_INDEX - 1].first - log.go
    plans[("waiting", 0)] = record_plan(offer + RECORD_WAIT, earlier, "collide_record_waiting",
                                        offer + RECORD_WAIT + 50 - earlier)
    for plan in plans.values():
        sims.submit(plan)
    outcome = base
    from_accept = set()
    for (output, offset), plan in plans.items():
        run = simulated(sims, plan)
        outcome.failures += run.failures
        flushes = [w for w in run.log.reg_writes if w[1] == bx.REG_CTRL and w[2] & CTRL_FLUSH]
        if not flushes:
            outcome.fail(f"{plan.name}: no flush logged")
            continue
        flush = flushes[0][0]
        got = te.records_in(run.log, te.segments(run.log)[0])
        if output == "waiting":
            if [r.beats for r in got] != [r.beats for r in records[:RECORD_INDEX]] \
                    or not all(r.complete for r in got):
                outcome.fail(f"{plan.name}: FLUSH written in cycle {flush} while record "
                             f"{RECORD_INDEX - 1} was held offered and the window of record "
                             f"{RECORD_INDEX} had finished: {len(got)} records left, expected "
                             f"the {RECORD_INDEX} before it whole and no other (section 11.2)")
            continue
        offers = [cycle for cycle in run.log.offers if cycle > target.first - 200]
        where = (f"{plan.name}: FLUSH written in cycle {flush}, {flush - target.first} "
                 f"cycles from the offer of record {RECORD_INDEX} without a flush (cycle "
                 f"{target.first})")
        if flush - target.first != offset:
            outcome.fail(f"{where}, planned {offset}")
        if [r.beats for r in got[:RECORD_INDEX]] != [r.beats for r in records[:RECORD_INDEX]]:
            outcome.fail(f"{where}: the records before it differ from the run without a flush")
        if any(not r.complete for r in got):
            outcome.fail(f"{where}: a record left without its last beat")
        if len(got) > RECORD_INDEX + 1:
            outcome.fail(f"{where}: {len(got) - RECORD_INDEX - 1} records after it")
        kept = len(got) > RECORD_INDEX
        if kept and got[RECORD_INDEX].beats != target.beats:
            outcome.fail(f"{where}: the record differs from the run without a flush")

        # the rule, from the offer and the flush of this run
        if offers and offers[0] != target.first:
            outcome.fail(f"{where}: the record was offered in cycle {offers[0]}")
        want = flush >= target.first - RECORD_OFFER_AFTER_FLUSH
        if kept != want:
            outcome.fail(f"{where}: record {'sent' if kept else 'dropped'}, but section "
                         f"11.2 {'sends' if want else 'drops'} a record first offered in "
                         f"cycle {target.first} beside a FLUSH write in cycle {flush}")
        if kept:
            from_accept.add((output, flush - got[RECORD_INDEX].first))
            if output == "stalled" and got[RECORD_INDEX].first <= target.first + RECORD_STALL:
                outcome.fail(f"{where}: first beat accepted in cycle "
                             f"{got[RECORD_INDEX].first}, inside the stall")
        te.note(f"{where}: record {'completed' if kept else 'abandoned'}")
    for offset in range(-3, 4):
        if ("stalled", offset) not in from_accept:
            outcome.fail(f"no stalled run with the FLUSH written {offset} cycles from the "
                         f"first accepted beat, only {sorted(from_accept)}")
    check(outcome)


# =============================================================================
# Round token beside the beat that needs it (sections 4.2, 4.3)
# =============================================================================
# With a bucket of one token the first round empties it, and the next round
# can open only from the token gained at s + INTERVAL, s being the first
# cycle of the stream, which is the cycle after the ENABLE write. A refused
# advance drops both beats as CORRUPT_TAG and leaves the first round open.

TOKEN_INTERVAL = 64
TOKEN_SLOT = 2400
TOKEN_OPEN = 1500
TOKEN_OFFSETS = (-1, 0, 1)


@functools.lru_cache(maxsize=None)
def plan_token_beside_beat():
    img = te.make_image(CODE, CODE_W, CODE_C)
    source = te.stream(CODE, 2, stim.SEEDS["small"], 0.30)
    script = PairScript().go()
    beats = []
    for slot, offset in enumerate(TOKEN_OFFSETS):
        base = 200 + TOKEN_SLOT * slot
        script.until(base).reset(4)
        script.load(img).reg(bx.REG_CFG_RATE, TOKEN_INTERVAL | (1 << 16))
        script.until(base + TOKEN_OPEN).reg(bx.REG_CTRL, CTRL_ENABLE)
        start = base + TOKEN_OPEN + 1
        when = [start + 2, start + 3, start + TOKEN_INTERVAL - 3,
                start + TOKEN_INTERVAL + offset]
        for at, beat in zip(when, [b for b in source.beats if b.tuser >> 16 & 3 == 0]):
            beats.append(stim.Beat(at, beat.tdata, beat.tuser, 0))
        script.until(start + TOKEN_INTERVAL + 40)
        script.read(counter("CORRUPT_TAG")).read(bx.REG_ROUNDS).read(bx.REG_STATUS)
    script.until(200 + TOKEN_SLOT * len(TOKEN_OFFSETS))
    return te.Plan("collide_token", script, beats)


def test_token_beside_beat(sims):
    plan = plan_token_beside_beat()
    outcome = simulated(sims, plan)
    log = outcome.log
    met = set()
    for span, planned in zip(case_spans(log, len(TOKEN_OFFSETS), outcome), TOKEN_OFFSETS):
        enables = [w for w in writes_in(log, span, bx.REG_CTRL) if w[2] == CTRL_ENABLE]
        stream_beats = in_span(log.beats, span)
        corrupt = reads_in(log, span, counter("CORRUPT_TAG"))
        if len(enables) != 1 or len(stream_beats) != 4 or not corrupt:
            outcome.fail(f"segment at {span[0]}: {len(enables)} ENABLE writes, "
                         f"{len(stream_beats)} beats, {len(corrupt)} counter reads")
            continue
        start = enables[0][0] + 1
        offset = stream_beats[3][0] - (start + TOKEN_INTERVAL)
        met.add(offset)
        where = (f"stream from cycle {start}, round 1 confirmed in cycle "
                 f"{stream_beats[3][0]} ({offset} from the token at s + INTERVAL)")
        if offset != planned:
            outcome.fail(f"{where}, planned {planned}")
        want = 2 if offset < 0 else 0
        if corrupt[0][2] != want:
            outcome.fail(f"{where}: CORRUPT_TAG {corrupt[0][2]}, expected {want}")
    for needed in TOKEN_OFFSETS:
        if needed not in met:
            outcome.fail(f"no case with round 1 confirmed {needed} cycles from the token")
    compared = te.evaluate(plan.name, log)
    outcome.failures += compared.failures
    check(outcome)


# =============================================================================
# IDLE timeout beside a beat (section 4.4)
# =============================================================================
# The open round closes at the end of cycle c + IDLE for the last beat
# accepted in cycle c, so a beat of that round in cycle c + IDLE is still
# accepted and one a cycle later is late.

IDLE_CYCLES = 50
IDLE_SLOT = 2000
IDLE_OPEN = 1500
IDLE_OFFSETS = (-1, 0, 1)


@functools.lru_cache(maxsize=None)
def plan_idle_beside_beat():
    img = te.make_image(CODE, CODE_W, CODE_C)
    source = te.stream(CODE, 1, stim.SEEDS["small"], 0.30)
    script = PairScript().go()
    beats = []
    for slot, offset in enumerate(IDLE_OFFSETS):
        base = 200 + IDLE_SLOT * slot
        script.until(base).reset(4)
        script.load(img).reg(bx.REG_CFG_INGEST, 8 | (3 << 4) | (IDLE_CYCLES << 8))
        script.reg(bx.REG_CTRL, CTRL_ENABLE)
        last = base + IDLE_OPEN + 1
        when = [last - 1, last, last + IDLE_CYCLES + offset]
        beats += [stim.Beat(at, b.tdata, b.tuser, 0) for at, b in zip(when, source.beats)]
        script.until(last + IDLE_CYCLES + 40)
        script.read(counter("LATE")).read(bx.REG_ROUNDS)
    script.until(200 + IDLE_SLOT * len(IDLE_OFFSETS))
    return te.Plan("collide_idle", script, beats)


def test_idle_beside_beat(sims):
    plan = plan_idle_beside_beat()
    outcome = simulated(sims, plan)
    log = outcome.log
    met = set()
    for span, planned in zip(case_spans(log, len(IDLE_OFFSETS), outcome), IDLE_OFFSETS):
        stream_beats = in_span(log.beats, span)
        late = reads_in(log, span, counter("LATE"))
        if len(stream_beats) != 3 or not late:
            outcome.fail(f"segment at {span[0]}: {len(stream_beats)} beats and {len(late)} "
                         f"LATE reads, expected 3 and 1")
            continue
        offset = stream_beats[2][0] - (stream_beats[1][0] + IDLE_CYCLES)
        met.add(offset)
        where = (f"beat in cycle {stream_beats[2][0]}, {offset} cycles from the end of the "
                 f"IDLE count after the beat in cycle {stream_beats[1][0]}")
        if offset != planned:
            outcome.fail(f"{where}, planned {planned}")
        want = 1 if offset > 0 else 0
        if late[0][2] != want:
            outcome.fail(f"{where}: LATE {late[0][2]}, expected {want}")
    for needed in IDLE_OFFSETS:
        if needed not in met:
            outcome.fail(f"no beat {needed} cycles from the end of the IDLE count")
    compared = te.evaluate(plan.name, log)
    outcome.failures += compared.failures
    check(outcome)


# =============================================================================
# Swap while a drain is pending (sections 5.3, 9.5, 11.3)
# =============================================================================
# Rounds arrive faster than the windows decode, so several windows are left
# when the drain is requested. The swap requested next must fall between two
# windows of the drain, and every round must still be committed exactly once.

PENDING_PERIOD = 100
PENDING_ROUNDS = 12
PENDING_RATE = 64 | (15 << 16)
PENDING_OLD = (CODE_C, 8)
PENDING_NEW = (1, 2)


@functools.lru_cache(maxsize=None)
def plan_swap_while_draining():
    old_c, old_cap = PENDING_OLD
    new_c, new_cap = PENDING_NEW
    old = te.make_image(CODE, CODE_W, old_c, extra=[(bx.REG_CFG_ITER, old_cap)])
    new = te.make_image(CODE, CODE_W, new_c, extra=[(bx.REG_CFG_ITER, new_cap)])
    source = te.stream(CODE, PENDING_ROUNDS, stim.SEEDS["nominal"], 0.30,
                       round_period=PENDING_PERIOD)
    script = PairScript().load(old).stage(new)
    script.reg(bx.REG_CFG_RATE, PENDING_RATE).reg(bx.REG_CTRL, CTRL_ENABLE).go()
    last = source.beats[-1].cycle
    script.until(last + 5).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
    script.until(last + 40).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.read(bx.REG_CTRL)
    script.poll(bx.REG_CTRL, CTRL_DRAIN | CTRL_SWAP, 0)
    script.finish()
    return te.Plan("collide_swap_draining", script, source.beats)


def test_swap_while_draining(sims):
    plan = plan_swap_while_draining()
    log, seconds, problems = sims.submit(plan).result()
    outcome = te.evaluate(plan.name, log, replay=te.observed_replay)
    outcome.sim_seconds = seconds
    outcome.failures[:0] = [f"{plan.name}: {problem}" for problem in problems]
    te.note(outcome.summary())
    writes = [w for w in log.reg_writes if w[1] == bx.REG_CTRL]
    drain = next((w[0] for w in writes if w[2] & CTRL_DRAIN), None)
    swap = [w[0] for w in writes if w[2] & CTRL_SWAP][-1]
    records = [r for r in te.records_in(log, te.segments(log)[0]) if r.complete]
    heads = [te.header(r.beats) for r in records]
    pending = [entry[2] for entry in outcome.reads(bx.REG_CTRL)][:1]
    if pending != [CTRL_ENABLE | CTRL_DRAIN | CTRL_SWAP]:
        outcome.fail(f"CTRL read {pending} after the swap request, expected the drain and "
                     f"the swap pending")

    # windows of the drain: those whose record leaves after the request
    draining = [(r, h) for r, h in zip(records, heads) if r.last > drain]
    ordinary = [(r, h) for r, h in draining if not h["final"]]
    if len(ordinary) < 2:
        outcome.fail(f"{len(ordinary)} ordinary windows left at the drain request, the case "
                     f"needs two")
    uses_new = []
    for record, h in draining:
        new = h["iter_x"] <= PENDING_NEW[1] and h["iter_z"] <= PENDING_NEW[1] and (
            h["final"] or h["commit"] == PENDING_NEW[0])
        old = h["final"] or h["commit"] == PENDING_OLD[0]
        if record.first <= swap and not old:
            outcome.fail(f"window {h['window']} left from cycle {record.first}, before the "
                         f"swap request in cycle {swap}, but commits {h['commit']}")
        uses_new.append(new and not (record.first <= swap))
    if True not in uses_new:
        outcome.fail("no window of the drain ran with the swapped configuration")
    elif uses_new != sorted(uses_new):
        outcome.fail(f"windows of the drain use the new configuration as {uses_new}")

    # every round up to the drain point committed once, in order
    first_tag = 0
    for h in heads:
        if h["tag"] != first_tag:
            outcome.fail(f"window {h['window']} starts at tag {h['tag']}, expected {first_tag}")
        first_tag = h["tag"] + h["commit"]
    if first_tag != PENDING_ROUNDS or not heads or not heads[-1]["final"]:
        outcome.fail(f"the windows commit up to tag {first_tag} and end "
                     f"{'with' if heads and heads[-1]['final'] else 'without'} a final window, "
                     f"expected every one of the {PENDING_ROUNDS} rounds and a final window")
    check(outcome)


# =============================================================================
# Table writes right after a refused swap (sections 9.3, 9.4, 9.5)
# =============================================================================
# A swap whose CRC_EXPECT is wrong is requested while a window decodes, so it
# is refused at the end of that window. The host polls CTRL and, as soon as
# SWAP reads clear, writes the image again with the right CRC_EXPECT, which
# puts the first bursts before the window's record offers its first beat.
# The refusal ends the pending state, so every beat of the rewrite must be
# answered OKAY and counted into the CRC, and the next swap must be accepted.
# The case runs on gross, whose record readout leaves enough cycles between
# the swap point and the record's first beat for the first bursts.

REFUSED_CODE = "gross"
REFUSED_W, REFUSED_OLD_C, REFUSED_NEW_C = 6, 3, 2
REFUSED_ROUNDS = 20
REFUSED_CAP = 8
REFUSED_WINDOW = 1
REFUSED_AFTER = 60
REFUSED_CRC = 1
REFUSED_NOISE_READ = 2


@functools.lru_cache(maxsize=None)
def plan_tables_after_refused_swap():
    capped = [(bx.REG_CFG_ITER, REFUSED_CAP)]
    old = te.make_image(REFUSED_CODE, REFUSED_W, REFUSED_OLD_C, extra=capped)
    new = te.make_image(REFUSED_CODE, REFUSED_W, REFUSED_NEW_C, extra=capped)
    wrong = te.make_image(REFUSED_CODE, REFUSED_W, REFUSED_NEW_C, extra=capped)
    wrong.registers = [(addr, value ^ 1 if addr == bx.REG_CRC_EXPECT else value)
                       for addr, value in wrong.registers]
    source = te.stream(REFUSED_CODE, REFUSED_ROUNDS, stim.SEEDS["nominal"], 0.30)
    last = REFUSED_WINDOW * REFUSED_OLD_C + REFUSED_W - 1
    close = [beat.cycle for beat in source.beats if beat.tlast][last]
    script = PairScript().start(old).stage(wrong)
    script.until(close + REFUSED_AFTER).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.poll(bx.REG_CTRL, CTRL_SWAP, 0)
    script.stage(new).read(bx.REG_STATUS).read(bx.REG_CRC_VALUE)
    script.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.poll(bx.REG_CTRL, CTRL_SWAP, 0).read(bx.REG_STATUS)
    script.finish()
    plan = te.Plan("collide_tables_after_refused", script, source.beats)
    plan.extra["crc"] = new.crc
    return plan


def test_tables_after_refused_swap(sims):
    plan = plan_tables_after_refused_swap()
    log, seconds, problems = sims.submit(plan).result()
    outcome = te.evaluate(plan.name, log, replay=te.observed_replay)
    outcome.sim_seconds = seconds
    outcome.failures[:0] = [f"{plan.name}: {problem}" for problem in problems]
    te.note(outcome.summary())
    span = te.segments(log)[0]
    swaps = [w[0] for w in writes_in(log, span, bx.REG_CTRL) if w[2] & CTRL_SWAP]
    records = [r for r in te.records_in(log, span) if r.complete]
    heads = [te.header(r.beats) for r in records]
    offers = [cycle for cycle in log.offers if te.inside(cycle, span)]
    if len(swaps) != 3 or len(records) <= REFUSED_WINDOW + 2 or len(offers) != len(records):
        outcome.fail(f"{len(swaps)} SWAP writes, {len(records)} records and {len(offers)} "
                     f"first beats offered, expected 3, more than {REFUSED_WINDOW + 2} and "
                     f"one offer a record")
        check(outcome)
    refused, accepted = swaps[1], swaps[2]
    closes = {b[2] & 0xFFFF: b[0] for b in in_span(log.beats, span) if b[3]}

    def limit(k):
        """Last cycle of a SWAP write that reaches window k (section 9.5)."""
        close = closes[heads[k]["tag"] + heads[k]["length"] - 1]
        return start_limit(close, offers[k - 1])

    # the refused request falls inside its window, after the start
    offer = offers[REFUSED_WINDOW]
    if not limit(REFUSED_WINDOW) + REFUSED_NOISE_READ < refused < offer:
        outcome.fail(f"refused SWAP written in cycle {refused}, outside window "
                     f"{REFUSED_WINDOW} after its start (limit {limit(REFUSED_WINDOW)}) and "
                     f"before its record (cycle {offer})")

    # the rewrite begins once SWAP reads clear, before the record
    ctrl = [r for r in in_span(log.reg_reads, span)
            if r[1] == bx.REG_CTRL and refused < r[0] < accepted]
    cleared = next((r[0] for r in ctrl if not r[2] & CTRL_SWAP), None)
    rewrite = [b for b in bursts_in(log, span) if refused < b.cycle < accepted]
    if cleared is None or not rewrite or not cleared < rewrite[0].cycle < offer:
        outcome.fail(f"SWAP read clear in cycle {cleared} and the rewrite began in cycle "
                     f"{rewrite[0].cycle if rewrite else None}, expected both before the "
                     f"record of window {REFUSED_WINDOW} (cycle {offer})")
    early = sum(cycle < offer for b in rewrite for cycle, _, _ in b.beats)
    te.note(f"{plan.name}: SWAP read clear {cleared - refused if cleared else None} cycles "
            f"after the refused request, {early} beats of the rewrite before the record "
            f"{offer - refused} cycles after it")

    # every beat of the rewrite is taken, so the CRC is that of the image
    answered = sorted({b.resp for b in rewrite})
    if answered != [OKAY]:
        outcome.fail(f"the rewrite after the refused swap was answered {answered}, "
                     f"expected OKAY only (section 9.3)")
    status = [r[2] for r in outcome.reads(bx.REG_STATUS) if refused < r[0]]
    crc = [r[2] for r in outcome.reads(bx.REG_CRC_VALUE) if refused < r[0] < accepted]
    want_refused = STATUS_TABLES_VALID | STATUS_SWAP_REFUSED | (REFUSED_CRC << 3)
    if len(status) < 2 or status[0] & STATUS_SWAP_FIELDS != want_refused:
        outcome.fail(f"STATUS after the refused swap {status[:1]}, expected the fields "
                     f"{want_refused:#x} of a CRC refusal")
    elif status[1] & STATUS_SWAP_FIELDS != STATUS_TABLES_VALID | (REFUSED_CRC << 3):
        outcome.fail(f"STATUS after the second swap {status[1]:#x}, expected it accepted "
                     f"with REFUSAL kept")
    if crc != [plan.extra["crc"]]:
        outcome.fail(f"CRC_VALUE after the rewrite {crc}, expected "
                     f"[{plan.extra['crc']:#x}] (section 9.4)")
    counts = {name: outcome.last_read(counter(name)) for name in ("CRC", "SWAP_REFUSE")}
    if counts != {"CRC": 1, "SWAP_REFUSE": 1}:
        outcome.fail(f"counters {counts} at the end, expected one CRC refusal")

    # the refusal keeps C, and the accepted swap reaches the first window it
    # meets by section 9.5 and every window after it
    for k, h in enumerate(heads):
        if h["final"]:
            continue
        reaches = k > REFUSED_WINDOW and accepted <= limit(k)
        open_side = k > REFUSED_WINDOW and limit(k) < accepted <= limit(k) + REFUSED_NOISE_READ
        later = any(h2["commit"] == REFUSED_NEW_C for h2 in heads[:k] if not h2["final"])
        want = REFUSED_NEW_C if reaches or later else REFUSED_OLD_C
        if h["commit"] != want and not open_side:
            outcome.fail(f"window {h['window']} commits {h['commit']}, expected {want} for "
                         f"the accepted SWAP write in cycle {accepted} against its limit "
                         f"{limit(k) if k else None}")
    te.note(f"{plan.name}: windows commit {[h['commit'] for h in heads]}, accepted SWAP "
            f"in cycle {accepted}, limits "
            f"{[limit(k) for k, h in enumerate(heads) if k and not h['final']]}")
    if not any(h["commit"] == REFUSED_NEW_C for h in heads):
        outcome.fail("no window decoded with the configuration of the accepted swap")
    check(outcome)
