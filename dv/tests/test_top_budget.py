# =============================================================================
# test_top_budget.py : tol_top budget limits that fall during a window
# =============================================================================
"""A restart made with room, followed by a fall of the budget's right side.

Section 6.6 lets the rule at the start of the new run's first iteration
decide it, so a fall during the restart's drain refuses that iteration. The
restart still counts, and the window commits the best state of its first run
(section 6.5), flagged budget-limited.

Every stream of a run carries the same 12 rounds, so window 0 decodes the
same way and decides its restart in the same cycle after its last round. One
further event follows that round by an offset that differs per stream, and a
flush ends the stream. In the backlog run the event is the close of round 12
with STEP equal to BOUND - TAIL, so one closed round leaves no room at all.
In the queued run a tag jump of six completes window 1 with erased rounds,
STEP is 0 and ZERO is larger than BOUND, so the queued window leaves no room.
The first stream of each run has no event and must run the restarted run.

A further run decodes window 0 at W 4, C 1 while a swap to W 12, C 6 is
pending. The windows that the active geometry queues behind it close and,
with ZERO above BOUND, refuse its later iterations (section 6.6). The swap is
accepted after window 0, so the window that follows has the new geometry and
is not yet complete when window 0 commits, and the budget check of the
records must take the queue from the active geometry, not from the windows
that actually followed.

The tail runs stop a window by the budget near its deadline, a drain's final
window of 9 and of 12 rounds and an ordinary window of 12, and hold each to
CFG_LATENCY.BOUND with the output ready (sections 6.6 and 12). The final
windows commit more rounds than C, so their readout is longer.

A last run decodes window 0 at W 12, C 6 while a swap to W 4, C 2 is
pending. The windows of the new geometry are complete before window 0
starts, and their deadlines come before window 0's own, so window 0 must
leave them room (section 6.6).
"""

import functools
import sys

import pytest

import topenv as te
from topenv import BOUND, CTRL_ENABLE, CTRL_FLUSH, CTRL_SWAP, START
from tolmodel import bitexact as bx
from tolmodel import stim

F = stim.Fault
BUILD = "top_budget"

# =============================================================================
# Stimulus and configuration
# =============================================================================

SIGMA = 0.42
ROUNDS = 13
ROUND_PERIOD = 64
CAP = 3
RESTARTS = 1
TAIL = 160
ITER_COST = 144
ZERO_DEFAULT = 256
ZERO_LARGE = 8192
JUMP = 6

# A round every 64 cycles needs a faster round-token refill than the reset
# value, so the bucket stays full and no advance is refused.
RATE = 32 | (15 << 16)

# flush and enable, in cycles before the next stream's first beat
FLUSH_BEFORE = 400
ENABLE_BEFORE = 200

# Offsets of the event after the closing beat of round 11, None for no event.
# With these rounds a fall at offset 560 or earlier refuses the restart, one
# at 630 or later comes after the new run has begun, and those between refuse
# its first iteration, so the sweep reaches both ends of the restart's drain.
OFFSETS = (None,) + tuple(range(540, 670, 10))

VARIANTS = {
    "backlog": dict(step=BOUND - TAIL, zero=ZERO_DEFAULT, jump=0, windows=1,
                    event_beat=-1, span=3800),
    "queued": dict(step=0, zero=ZERO_LARGE, jump=JUMP, windows=2, event_beat=1,
                   span=5000),
}


def budget_registers(variant):
    v = VARIANTS[variant]
    return [(bx.REG_CFG_ITER, CAP | (RESTARTS << 8)),
            (bx.REG_CFG_BUDGET, v["step"] | (TAIL << 16)),
            (bx.REG_CFG_COST, ITER_COST | (v["zero"] << 16))]


@functools.lru_cache(maxsize=None)
def base_stream(variant):
    """Rounds 0 to 12 from cycle 0, with the tag jump of the queued run."""
    v = VARIANTS[variant]
    faults = (F("tag_jump", ROUNDS - 1, value=v["jump"]),) if v["jump"] else ()
    return te.stream("gross", ROUNDS, stim.SEEDS["stats"], SIGMA, start=0,
                     round_period=ROUND_PERIOD, faults=faults)


def stream_beats(variant, offset):
    """Beats of one stream from cycle 0 and the cycles of its two events.

    Returns (beats, close, event): close is the closing beat of round 11 and
    event the cycle of the event beat of round 12, None without one.
    """
    source = base_stream(variant)
    pairs = list(zip(source.beats, source.origin))
    close = max(b.cycle for b, o in pairs if o["round"] == ROUNDS - 2)
    beats = [b for b, o in pairs if o["round"] < ROUNDS - 1]
    if offset is None:
        return beats, close, None
    last = [b for b, o in pairs if o["round"] == ROUNDS - 1]
    shift = close + offset - last[VARIANTS[variant]["event_beat"]].cycle
    beats += [stim.Beat(b.cycle + shift, b.tdata, b.tuser, b.tlast) for b in last]
    return beats, close, close + offset


@functools.lru_cache(maxsize=None)
def plan_fall(variant):
    img = te.make_image("gross", 12, 6, SIGMA, budget_registers(variant))
    script = te.Script().load(img)
    script.reg(bx.REG_CFG_RATE, RATE)
    script.reg(bx.REG_CTRL, CTRL_ENABLE).go()
    span = VARIANTS[variant]["span"]
    beats, events = [], []
    for number, offset in enumerate(OFFSETS):
        origin = START + number * span
        own, close, event = stream_beats(variant, offset)
        beats += te.shifted(own, origin)
        events.append(dict(offset=offset, close=origin + close,
                           event=None if event is None else origin + event))
        if event is not None:
            script.until(origin + event + 64).peek(bx.REG_STATUS)
        script.until(origin + span - FLUSH_BEFORE).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH)
        script.until(origin + span - ENABLE_BEFORE).reg(bx.REG_CTRL, CTRL_ENABLE)
    script.finish(drain=False, settle=64)
    return te.Plan(f"budget_fall_{variant}", script, beats, extra=dict(events=events))


# =============================================================================
# Queued windows while a swap is pending
# =============================================================================
PENDING_FIRST = (4, 1)
PENDING_SECOND = (12, 6)
PENDING_CAP = 24

# SWAP write after the close of round 3, where window 0 has started and no
# round closes within 20 cycles
SWAP_AFTER = 40


def pending_registers():
    return [(bx.REG_CFG_ITER, PENDING_CAP),
            (bx.REG_CFG_BUDGET, TAIL << 16),
            (bx.REG_CFG_COST, ITER_COST | (ZERO_LARGE << 16))]


@functools.lru_cache(maxsize=None)
def plan_swap_pending():
    first = te.make_image("gross", *PENDING_FIRST, SIGMA, pending_registers())
    second = te.make_image("gross", *PENDING_SECOND, SIGMA, pending_registers())
    script = te.Script().load(first).stage(second)
    script.reg(bx.REG_CFG_RATE, RATE)
    script.reg(bx.REG_CTRL, CTRL_ENABLE).go()
    source = te.stream("gross", ROUNDS, stim.SEEDS["stats"], SIGMA,
                       round_period=ROUND_PERIOD)
    close = max(b.cycle for b, o in zip(source.beats, source.origin) if o["round"] == 3)
    script.until(close + SWAP_AFTER).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.finish()
    return te.Plan("budget_swap_pending", script, source.beats, extra=dict(close=close))


@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected tests."""
    binary = te.build_top_shared(BUILD)
    names = {item.originalname for item in request.session.items
             if item.module is sys.modules[__name__]}
    plans = []
    if "test_restart_after_falling_limit" in names:
        plans += [plan_fall(name) for name in VARIANTS]
    if "test_queue_with_swap_pending" in names:
        plans.append(plan_swap_pending())
    if "test_tail_at_budget_stop" in names:
        plans += [plan_tail(name) for name in TAIL_VARIANTS]
    if "test_swap_to_smaller_window" in names:
        plans.append(plan_swap_smaller())
    batch = te.RestartBatch(binary, plans, jobs=2)
    yield batch
    batch.close()


# =============================================================================
# Checks
# =============================================================================

def outcome_class(h, p):
    """0 restart refused, 1 restart made and its first iteration refused,
    2 restarted run started."""
    name = "xz"[p]
    iterations, restarts = h[f"iter_{name}"], h[f"restart_{name}"]
    if restarts == 0:
        return 0
    return 1 if iterations == CAP * restarts else 2


@pytest.mark.parametrize("variant", list(VARIANTS))
def test_restart_after_falling_limit(sims, variant):
    plan = plan_fall(variant)
    outcome = sims.run(plan, latency_limit=BOUND)
    events = plan.extra["events"]
    windows = VARIANTS[variant]["windows"]

    # window 0 of every stream, with the port cycles of its stream
    streams = {}
    for segment, _, record, view, _ in outcome.matched:
        streams.setdefault(view.stream, []).append((te.header(record.beats), record, view))
    if sorted(streams) != list(range(len(OFFSETS))):
        outcome.fail(f"records of streams {sorted(streams)}, expected 0 to "
                     f"{len(OFFSETS) - 1}")
    for number, entries in streams.items():
        wanted = windows if events[number]["event"] is not None else 1
        if len(entries) != wanted:
            outcome.fail(f"stream {number}: {len(entries)} records, expected {wanted}")

    status = {}
    for cycle, addr, data, _, tag in outcome.log.logged:
        if addr == bx.REG_STATUS and tag == "Q":
            status[cycle] = (data >> 16) & 0x1F

    # the plan counts cycles from the digitizer start, the log from reset
    go = outcome.log.go or 0
    rows = []
    for number, entries in sorted(streams.items()):
        h, record, view = entries[0]
        event = {key: value if key == "offset" or value is None else go + value
                 for key, value in events[number].items()}
        classes = [outcome_class(h, p) for p in (0, 1)]

        # the model's own run list of a refused first iteration
        for p in (0, 1):
            runs = [run["iterations"] for run in view.types[p]["result"].runs]
            if classes[p] == 1 and runs != [CAP, 0]:
                outcome.fail(f"stream {number} type {'XZ'[p]}: model runs {runs}, expected "
                             f"[{CAP}, 0]")
        backlog = [value for cycle, value in status.items()
                   if event["event"] is not None and event["event"] < cycle < event["event"] + 128]
        rows.append(dict(offset=event["offset"], classes=classes,
                         iterations=(h["iter_x"], h["iter_z"]),
                         restarts=(h["restart_x"], h["restart_z"]),
                         limited=(h["budget_x"], h["budget_z"]),
                         converged=(h["conv_x"], h["conv_z"]),
                         commit=record.first - event["close"],
                         event=None if event["event"] is None else event["event"] - event["close"],
                         backlog=backlog[0] if backlog else None))
        if h["window"] != 0:
            outcome.fail(f"stream {number}: first record is window {h['window']}")

    for row in rows:
        te.note(f"{outcome.name}: offset {row['offset']} iterations {row['iterations']} "
                f"restarts {row['restarts']} limited {row['limited']} converged "
                f"{row['converged']} class {row['classes']} first record beat "
                f"{row['commit']} after round 11 closed, BACKLOG {row['backlog']}")

    # without the event the restarted run starts and the budget never binds
    if rows and rows[0]["offset"] is None:
        first = rows[0]
        if first["classes"] != [2, 2] or any(first["limited"]):
            outcome.fail(f"stream without a fall: {first}, expected a restart and its run "
                         f"for both types, not budget-limited")
    else:
        outcome.fail("no record of the stream without a fall")

    # A later fall leaves the right side higher in every cycle, so with the
    # same data a window can only run more.
    swept = [row for row in rows if row["offset"] is not None]
    for before, after in zip(swept, swept[1:]):
        for p in (0, 1):
            if after["iterations"][p] < before["iterations"][p] \
                    or after["restarts"][p] < before["restarts"][p]:
                outcome.fail(f"type {'XZ'[p]}: the fall at offset {after['offset']} gave "
                             f"{after['iterations'][p]} iterations and {after['restarts'][p]} "
                             f"restarts, fewer than the earlier fall at offset "
                             f"{before['offset']}")

    # the sweep reaches a fall before the restart, in its drain and after it
    seen = {c for row in swept for c in row["classes"]}
    if seen != {0, 1, 2}:
        outcome.fail(f"the falls gave classes {sorted(seen)} only, expected a refused "
                     f"restart, a refused first iteration and a started run")
    reached = [row for row in swept if 1 in row["classes"]]
    for row in reached:
        if row["event"] > row["commit"]:
            outcome.fail(f"offset {row['offset']}: first iteration refused, but the window "
                         f"committed before the limit fell")
    te.note(f"{outcome.name}: {len(reached)} of {len(swept)} falls refused the first "
            f"iteration of a restarted run, offsets {[row['offset'] for row in reached]}")
    te.save_summary(outcome, dict(rows=rows))
    assert not outcome.failures, outcome.report()


def test_queue_with_swap_pending(sims):
    plan = plan_swap_pending()
    outcome = sims.run(plan, latency_limit=BOUND)
    entries = [(te.header(record.beats), record, view, model)
               for _, _, record, view, model in outcome.matched]
    if len(entries) < 2:
        outcome.fail(f"{len(entries)} records, expected window 0 and the windows after the swap")
        assert not outcome.failures, outcome.report()
    (h, record, view, model), (h_next, _, view_next, _) = entries[:2]
    if (view.length, view.commit) != PENDING_FIRST or view_next.length != PENDING_SECOND[0]:
        outcome.fail(f"windows of L {view.length}, C {view.commit} and then L "
                     f"{view_next.length}, expected {PENDING_FIRST} and then L "
                     f"{PENDING_SECOND[0]}")

    # the queue of the active geometry stops window 0, not its first iteration
    for p in (0, 1):
        name = "xz"[p]
        if not h[f"budget_{name}"] or h[f"conv_{name}"] or h[f"iter_{name}"] == 0:
            outcome.fail(f"window 0 type {name.upper()}: iterations {h[f'iter_{name}']}, "
                         f"converged {h[f'conv_{name}']}, limited {h[f'budget_{name}']}, "
                         f"expected a budget stop after its first iterations")

    # At window 0's first record beat the first queued window of the active
    # geometry has closed while the window that followed the swap has not,
    # and against D - TAIL alone a further iteration would still fit.
    stream = model.all_streams[view.stream]
    t = record.first
    queued = stream.rounds[view.first + PENDING_FIRST[1] + PENDING_FIRST[0] - 1]
    following = stream.rounds[view_next.first + view_next.length - 1]
    start = view.stamp
    alone = start + BOUND - TAIL
    if not (queued.closed and queued.stamp <= t < following.stamp):
        outcome.fail(f"queued round stamped {queued.stamp}, next window's last round "
                     f"{following.stamp}, record beat {t}: the queue is not the active one")
    if t + ITER_COST > alone:
        outcome.fail(f"record beat {t}: no iteration fits before D - TAIL = {alone}, "
                     f"the queue is not what stops the window")
    te.note(f"{outcome.name}: window 0 ran {h['iter_x']} and {h['iter_z']} iterations, "
            f"queued round closed at {queued.stamp}, window after the swap complete at "
            f"{following.stamp}, first record beat {t}")
    assert not outcome.failures, outcome.report()


# =============================================================================
# Tail of a window stopped by the budget
# =============================================================================
# Flooding min-sum with two restarts and OSC 3 at a noise level where no run
# converges, so every run ends on oscillation and the budget stops the
# window. The final window of 9 rounds is drained 100 cycles after its last
# round closed. The final window of 12 rounds is drained in the middle of
# round 11, whose other beats are not sent. The ordinary window is window 0
# of 12 rounds, after which no round arrives.
TAIL_SIGMA = 0.42
TAIL_ITER = 24 | (2 << 8) | (3 << 16)
TAIL_ALGO = (12 << 4) | te.ALGO_FLOODING
TAIL_SPAN = 6200
TAIL_SEED = 0x7011_0100
TAIL_DRAIN_AFTER = 100
TAIL_HALF_ROUND = 20
TAIL_VARIANTS = {"final": 9, "final_full": 12, "ordinary": 12}


@functools.lru_cache(maxsize=None)
def plan_tail(variant):
    rounds = TAIL_VARIANTS[variant]
    img = te.make_image("gross", 12, 6, TAIL_SIGMA, [(bx.REG_CFG_ITER, TAIL_ITER),
                                                     (bx.REG_CFG_ALGO, TAIL_ALGO)])
    script = te.Script().load(img)
    script.reg(bx.REG_CFG_RATE, RATE)
    script.reg(bx.REG_CTRL, CTRL_ENABLE).go()
    source = te.stream("gross", rounds, TAIL_SEED, TAIL_SIGMA, start=0,
                       round_period=ROUND_PERIOD)
    beats = list(source.beats)
    if variant == "final_full":
        last = [b for b, o in zip(source.beats, source.origin) if o["round"] == rounds - 1]
        beats = beats[:len(beats) - len(last) + TAIL_HALF_ROUND]
    if variant != "ordinary":
        script.drain(START + max(b.cycle for b in beats) + TAIL_DRAIN_AFTER)
    beats = te.shifted(beats, START)
    script.until(START + TAIL_SPAN - FLUSH_BEFORE).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH)
    script.until(START + TAIL_SPAN - ENABLE_BEFORE).reg(bx.REG_CTRL, CTRL_ENABLE)
    script.finish(drain=False, settle=64)
    return te.Plan(f"budget_tail_{variant}", script, beats)


@pytest.mark.parametrize("variant", list(TAIL_VARIANTS))
def test_tail_at_budget_stop(sims, variant):
    plan = plan_tail(variant)
    outcome = sims.run(plan, latency_limit=BOUND)
    entries = [(te.header(record.beats), view) for _, _, record, view, _ in outcome.matched]
    length = TAIL_VARIANTS[variant]
    final = variant != "ordinary"
    if [(view.length, view.final) for _, view in entries] != [(length, final)]:
        outcome.fail(f"windows {[(view.length, view.final) for _, view in entries]}, "
                     f"expected one of L {length}, final {final}")
    for h, view in entries:
        if not (h["budget_x"] and h["budget_z"]) or h["conv_x"] or h["conv_z"]:
            outcome.fail(f"window {view.number}: limited {h['budget_x']}{h['budget_z']} "
                         f"converged {h['conv_x']}{h['conv_z']}, expected both types "
                         f"stopped by the budget")
    te.note(f"{outcome.name}: iterations {[(h['iter_x'], h['iter_z']) for h, _ in entries]}, "
            f"restarts {[(h['restart_x'], h['restart_z']) for h, _ in entries]}, latencies "
            f"{[entry[2] for entry in outcome.latencies]}")
    assert not outcome.failures, outcome.report()


# =============================================================================
# Windows after a swap to a smaller W
# =============================================================================
# Window 0 of W 12, C 6 decodes to its budget stop while a swap to W 4, C 2
# is pending. Rounds 0 to 11 are all that arrive, so no window of the active
# geometry is queued, while the new geometry forms windows of rounds 6 to 9
# and 8 to 11 from rounds closed before window 0 started. Their deadlines
# come 128 and 0 cycles before window 0's own.
SMALLER_FIRST = (12, 6)
SMALLER_SECOND = (4, 2)
SMALLER_ROUNDS = 12


@functools.lru_cache(maxsize=None)
def plan_swap_smaller():
    registers = [(bx.REG_CFG_ITER, TAIL_ITER), (bx.REG_CFG_ALGO, TAIL_ALGO)]
    first = te.make_image("gross", *SMALLER_FIRST, TAIL_SIGMA, registers)
    second = te.make_image("gross", *SMALLER_SECOND, TAIL_SIGMA, registers)
    script = te.Script().load(first).stage(second)
    script.reg(bx.REG_CFG_RATE, RATE)
    script.reg(bx.REG_CTRL, CTRL_ENABLE).go()
    source = te.stream("gross", SMALLER_ROUNDS, TAIL_SEED, TAIL_SIGMA,
                       round_period=ROUND_PERIOD)
    close = max(b.cycle for b in source.beats)
    script.until(close + SWAP_AFTER).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
    script.finish(drain=False)
    return te.Plan("budget_swap_smaller", script, source.beats, extra=dict(close=close))


def test_swap_to_smaller_window(sims):
    plan = plan_swap_smaller()
    outcome = sims.run(plan, latency_limit=BOUND)
    geometry = [(view.length, view.commit) for _, _, _, view, _ in outcome.matched]
    if geometry[:1] != [SMALLER_FIRST] or SMALLER_SECOND not in geometry[1:]:
        outcome.fail(f"windows {geometry}, expected {SMALLER_FIRST} and then windows of "
                     f"{SMALLER_SECOND}")
    te.note(f"{outcome.name}: windows {geometry}, latencies "
            f"{[entry[2] for entry in outcome.latencies]}")
    assert not outcome.failures, outcome.report()
