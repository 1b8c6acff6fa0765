# =============================================================================
# test_top_random.py : tol_top on random configurations, streams and events
# =============================================================================
"""Random top-level runs of tol_top against the block model.

Each seed draws a code, a configuration, a stream and a list of host events
at random times, and the run is compared with the model record by record,
register read by register read. The model hands each window over at the
cycles that sections 9.5 and 11.2 give at the ports (the first offer of a
record and the closing beat of a window's last round), so every flush and
swap request falls on its specified side of every window, and a SWAP write
where section 9.5 leaves the side open fails as a draw collision. Half of
the flush and swap events wait for the end of a window's readout, so they
fall next to a record's first offer. Swaps change the
check update, the schedule and OSD from one configuration to the next, and
about half of the unbounded runs change the code, the noise table, W and C
at once by a swap under FLUSH, followed by a stream of the new code. Windows
of the configuration that section 6.6 bounds are held to 4,608 cycles when
the output is ready throughout, every planned swap must have its planned
outcome, and every converged or OSD-corrected window type is checked over
GF(2). Ring overflow follows section 4.6 with the cycles in which the
design's ring freed slots, which tb_top logs because a window's load is not
seen at the ports. CI runs the seeds of SEEDS, and TOL_LONG=1 adds
TOL_RANDOM_SEEDS longer runs and TOL_RANDOM_BOUNDED_SEEDS longer runs of the
bounded configuration with the output ready.
"""

import bisect
import functools
import os
import random
import sys
import threading
import time

import pytest

import test_top_osd as top_osd
import topenv as te
from topenv import BOUND, CTRL_DRAIN, CTRL_ENABLE, CTRL_FLUSH, CTRL_SWAP, START
from tolmodel import bitexact as bx
from tolmodel import compiler, image, stim

LONG = os.environ.get("TOL_LONG") == "1"
BUILD = "top_random"

SEEDS = (4, 5, 7, 31)
LONG_FIRST = 1000
LONG_SEEDS = int(os.environ.get("TOL_RANDOM_SEEDS", "48"))
LONG_RANGE = range(LONG_FIRST, LONG_FIRST + LONG_SEEDS)
BOUNDED_FIRST = 2000
BOUNDED_RANGE = range(BOUNDED_FIRST,
                      BOUNDED_FIRST + int(os.environ.get("TOL_RANDOM_BOUNDED_SEEDS", "8")))

ROUNDS = (8, 12)
LONG_ROUNDS = (30, 60)

# CI runs keep their stream within this many cycles, about 60 s of simulation,
# and long runs each stream within LONG_STREAM_CYCLES
CI_STREAM_CYCLES = 10000
LONG_STREAM_CYCLES = 100000

CODES = ("gross", "bb72", "paired")
ALPHA_RESET = 12
BUDGET_RESET = 144 | (160 << 16)
ZERO_RESET = 256
INGEST_RESET = 8 | (3 << 4) | (256 << 8)
RATE_RESET = 384 | (8 << 16)

COUNTER = {name: bx.REG_COUNTER0 + 4 * i for name, i in bx.FAULT.items()}
STREAM_COUNTERS = ("CLIPPED", "LEAK", "MISSING", "LATE", "DUP_BEAT", "MALFORMED",
                   "CORRUPT_TAG", "RESYNC", "FLUSHED")
STREAM_BITS = sum(1 << bx.FAULT[name] for name in STREAM_COUNTERS)
RECORD_COUNTS = {bx.REG_WINDOWS: lambda h: 1,
                 COUNTER["UNCONVERGED"]: lambda h: h["unconv_x"] or h["unconv_z"],
                 COUNTER["OSD_CORRECTED"]: lambda h: h["osd_corr_x"] or h["osd_corr_z"],
                 COUNTER["OSD_FAILED"]: lambda h: h["osd_fail_x"] or h["osd_fail_z"]}
STATIC_REGISTERS = (bx.REG_ID, bx.REG_VERSION, bx.REG_IRQ_ENABLE, bx.REG_CRC_EXPECT,
                    bx.REG_CRC_VALUE, bx.REG_CODE_N, bx.REG_CODE_X, bx.REG_CODE_Z,
                    bx.REG_CFG_WINDOW, bx.REG_CFG_ALGO, bx.REG_CFG_ITER,
                    bx.REG_CFG_LATENCY, bx.REG_CFG_BUDGET, bx.REG_CFG_COST,
                    bx.REG_CFG_INGEST, bx.REG_CFG_RATE)
# Read mid-run as well. check_timed_reads compares the record counts, CTRL
# and TABLES_VALID. ROUNDS, LATENCY_MAX, ITER_LEN, OVERFLOW, TABLE_WRITE and
# the other STATUS and IRQ_STATUS bits follow window timing that the model
# does not hold, so they are compared at the end only (IRQ_STATUS also
# against o_irq in the cycle of every read).
TIMED_REGISTERS = (bx.REG_CTRL, bx.REG_STATUS, bx.REG_IRQ_STATUS, bx.REG_WINDOWS,
                   bx.REG_ROUNDS, bx.REG_LATENCY_MAX, bx.REG_ITER_LEN,
                   COUNTER["UNCONVERGED"], COUNTER["OSD_CORRECTED"],
                   COUNTER["OSD_FAILED"], COUNTER["OVERFLOW"], COUNTER["TABLE_WRITE"])
FINAL_EXTRA = (COUNTER["OSD_CORRECTED"], COUNTER["OSD_FAILED"], bx.REG_IRQ_STATUS)

# words per table at the full size, interface section 9.1
TABLE_WORDS = {image.TAB_ROW: 2304, image.TAB_CMAP: 144, image.TAB_GROUP: 36,
               image.TAB_LAYER: 108, image.TAB_MASK: 1152, image.TAB_NOISE: 432,
               image.TAB_COL: 2304}

# Swap rules of section 9.5: a SWAP write up to SWAP_AFTER_CLOSE cycles after
# the closing beat of a window's last round, or up to te.swap_before_offer()
# cycles before the first offer of the previous window's record, comes before
# the window. The two cycles after SWAP_AFTER_CLOSE are open.
SWAP_AFTER_CLOSE = 20
SWAP_OPEN_AFTER_CLOSE = 22
# A record offered up to this many cycles after a FLUSH write is sent whole
FLUSH_KEEPS = 2
# A final window starts once the drain request has reached the sequencer,
# within 1 + 17 + 32 cycles of the CTRL write, and the readout before it has
# ended, which is before that record's first offer (section 5.3), and a noise
# read can delay it by two cycles (section 9.3). A SWAP write later than both
# margins comes after it, and one between the request and the margins is open.
FINAL_AFTER_REQUEST = 64
FINAL_AFTER_OFFER = 16
# A DRAIN, FLUSH or disable write up to this many cycles after the last beat
# of a drain's final record may find the drain pending or completed
DRAIN_OPEN = 2
# Cycles a drawn SWAP write keeps after and before every cycle in which a
# round can close, which keeps it off the open cycles after a closing beat and
# off the closes without a beat
SWAP_CLEAR_AFTER = 100
SWAP_CLEAR_BEFORE = 32
# Clearance after a close that test_swap_requests_clear_of_closes holds the
# guard to
CLOSE_CLEARANCE = 64
# Faults after which a round can close other than by a beat, and the host
# events after which windows form from new rounds
UNCLOSED_FAULTS = ("missing", "late", "out_of_order", "corrupt_tag", "tag_jump", "tag_restart",
                   "tag_rapid", "partial", "dup_beat", "malformed_type", "malformed_align",
                   "malformed_range")
RESTART_EVENTS = ("drain", "flush", "disable", "backpressure_drain_flush", "resize")
# Cycles past CFG_LATENCY.BOUND after which the record of a window is taken
# as offered
OFFER_MARGIN = 1000
QUIET = 8
STATUS_BUSY = 1 << 7
# Cycles a table read may take with no window in decode
TABLE_READ_WAIT = 2000

EVENTS = {"read_static": 3, "read_timed": 3, "read_counter": 3, "clear_counter": 1,
          "drain": 1.5, "flush": 0.7, "disable": 0.3, "swap": 1.0, "refused_swap": 0.3,
          "refused_resize": 0.4, "table_read": 1.5, "crc": 0.7, "backpressure": 1.0,
          "backpressure_drain_flush": 0.8, "irq_enable": 0.5}

# Share of the unbounded runs whose stream changes code at a swap under
# FLUSH, and of the configurations drawn for many short restarts
RESIZE_SHARE = 0.5
RESTART_SHARE = 0.25
# Share of the flush, disable and swap events placed at the end of a window's
# readout, shortly before its record's first offer
RECORD_SHARE = 0.5
# Cycles drawn after BUSY reads 0 before such a write. With up to 12 cycles
# the record's first offer came 26 to 37 cycles after the write, so 48 puts
# the write on either side of it.
READOUT_WAIT = 48
# Largest CFG_LATENCY.BOUND drawn for many restarts
RESTART_BOUND_MAX = 16000
# Largest W of a short run with a code change, which decodes two streams
RESIZE_SHORT_W = 4
# Cycles from the estimated release of the code-change flush to the first
# beat of the next code's stream
RESIZE_PAUSE = 1500


# =============================================================================
# Draw
# =============================================================================

@functools.lru_cache(maxsize=None)
def code_tables(name, w, c):
    if name == "paired":
        code = top_osd.paired_code()
        return code, compiler.compile_pair(code, w=w, c=c)
    return te.code_of(name), te.tables_of(name, w, c)


def draw_config(rng, name, bounded, window=None, previous=None, long_runs=True, widest=12):
    """Staged registers of one decoding configuration.

    A bounded draw keeps every condition of the latency bound of section
    6.6 (default table, W 12, C 6, cap 24, reset governor and costs) and
    varies only what the bound does not restrict. A configuration swapped
    in after ``previous`` mostly changes its check update, schedule or OSD.
    A draw for many restarts caps each run at a few iterations, and in long
    runs raises CFG_LATENCY.BOUND so that up to 15 restarts fit.
    """
    if bounded:
        w, c = 12, 6
    elif window is not None:
        w, c = window
    else:
        w = rng.randint(2, widest)
        c = rng.randint(1, w - 1)
    code, tables = code_tables(name, w, c)
    cycles = max(table.timing.cycles for table in tables)

    sum_product = rng.random() < 0.35
    flooding = rng.random() < 0.4
    osd = rng.random() < 0.4
    if previous is not None:
        if rng.random() < 0.7:
            osd = not previous["osd"]
        if rng.random() < 0.5:
            sum_product, flooding = previous["sum_product"], previous["flooding"]
            if rng.random() < 0.5:
                sum_product = not sum_product
            else:
                flooding = not flooding
    alpha = ALPHA_RESET if sum_product else rng.randint(1, 16)
    beta = 0 if rng.random() < 0.7 else rng.randint(1, 7)
    algo = (int(sum_product) | (int(flooding) << 1) | (int(osd) << 2) | (alpha << 4)
            | (beta << 12))
    cap = 24 if bounded or rng.random() < 0.5 else rng.randint(1, 40)
    restarts = 0 if rng.random() < 0.5 else rng.randint(1, 15)
    many_restarts = not bounded and rng.random() < RESTART_SHARE
    if many_restarts:
        cap = rng.randint(1, 3)
        restarts = rng.randint(8, 15)
    osc = 0 if rng.random() < 0.5 else rng.randint(1, 6)
    registers = [(bx.REG_CFG_ALGO, algo), (bx.REG_CFG_ITER, cap | (restarts << 8) | (osc << 16))]
    latency, budget, cost = BOUND, BUDGET_RESET, cycles | (ZERO_RESET << 16)
    if many_restarts:
        iteration = cycles * (1.2 if flooding else 1.0)
        if long_runs:
            work = restart_work(cap, restarts, iteration, osd)
            latency = min(RESTART_BOUND_MAX, int(work) + 1000)
        budget = rng.randint(0, 60) | (rng.randint(100, 200) << 16)
    elif not bounded and rng.random() < 0.5:
        latency = rng.randint(3200, BOUND)
        budget = rng.randint(0, 300) | (rng.randint(100, 400) << 16)
        cost = rng.randint(cycles, cycles + 120) | (rng.randint(128, 512) << 16)
    registers += [(bx.REG_CFG_BUDGET, budget), (bx.REG_CFG_COST, cost),
                  (bx.REG_CFG_LATENCY, latency)]
    config = dict(w=w, c=c, cycles=cycles, cap=cap, restarts=restarts, osd=osd,
                  flooding=flooding, sum_product=sum_product, alpha=alpha, beta=beta,
                  latency=latency, many_restarts=many_restarts, registers=registers)
    return code, tables, config


def restart_work(cap, restarts, iteration, osd):
    """Cycles of every run and restart drain of one window, section 6.6."""
    drain = iteration + iteration + 44 + 26
    return (1 + restarts) * cap * iteration + restarts * drain + (1000 if osd else 0)


def window_time(config):
    """Longest decode of one window of a configuration, for the input rate."""
    iteration = config["cycles"] * (1.2 if config["flooding"] else 1.0)
    work = restart_work(config["cap"], config["restarts"], iteration, config["osd"]) + 800
    return min(config["latency"], work)


def draw_ingest(rng):
    if rng.random() < 0.5:
        return INGEST_RESET, RATE_RESET
    gap = rng.randint(1, 15)
    confirm = rng.randint(0, min(15, gap + 1))
    idle = rng.choice([0, 256, rng.randint(16, 2000)])
    burst = rng.randint(max(gap, confirm, 1), 15)
    interval = rng.choice([384, rng.randint(100, 768)])
    return gap | (confirm << 4) | (idle << 8), interval | (burst << 16)


def draw_faults(rng, rounds, count, gap):
    """Stream faults away from the first two and the last round."""
    names = ["missing", "repeated", "late", "out_of_order", "corrupt_tag", "tag_jump",
             "tag_restart", "tag_rapid", "partial", "all_clipped", "dup_beat",
             "malformed_type", "malformed_align", "malformed_range"]
    faults, used = [], set()
    for _ in range(count):
        name = rng.choice(names)
        r = rng.randint(2, rounds - 3)
        if r in used or r + 1 in used or r - 1 in used:
            continue
        used.add(r)
        # A jump within GAP inserts its erased rounds at once, so it is kept
        # to five rounds, which the ring takes beside a full window.
        jump = rng.choice([rng.randint(1, min(5, gap)), rng.randint(gap + 1, 40)])
        faults.append(stim.Fault(name, r, beat=rng.randint(0, 20), count=rng.randint(1, 8),
                                 bit=rng.randint(0, 15),
                                 lag=rng.randint(1, min(3, rounds - 1 - r)),
                                 value={"tag_jump": jump, "malformed_type": rng.choice([2, 3])
                                        }.get(name, 0)))
    return tuple(faults)


def retime(beats, rng, period, long_runs):
    """Beats with the gaps between rounds redrawn, in send order.

    Gaps of more than 24 cycles separate rounds and are redrawn around
    ``period`` (the stimulus is drawn at te.PERIOD), with bursts of up to
    three rounds back to back whose time is added to the next ordinary gap,
    and some long pauses. Shorter gaps are kept, so the faults that reorder
    or repeat rounds keep their order.
    """
    stretch = period - te.PERIOD
    burst_prob = rng.choice([0.0, 0.1, 0.25])
    pause_prob, pause = (0.05, 9000) if long_runs else (0.03, 4000)
    out, owed, run, last_old, last_new = [], 0, 0, None, None
    for beat in beats:
        if last_old is None:
            cycle = beat.cycle
        else:
            gap = beat.cycle - last_old
            if gap > 24:
                if run < 3 and rng.random() < burst_prob:
                    new_gap = rng.randint(1, 30)
                    owed += gap - new_gap
                    run += 1
                elif rng.random() < pause_prob:
                    new_gap = gap + owed + rng.randint(2000, pause)
                    owed, run = 0, 0
                else:
                    new_gap = max(25, int((gap + stretch) * rng.uniform(0.85, 1.3))) + owed
                    owed, run = 0, 0
                gap = new_gap
            cycle = last_new + gap
        out.append(stim.Beat(cycle, beat.tdata, beat.tuser, beat.tlast))
        last_old, last_new = beat.cycle, cycle
    return out


def image_for(name, code, tables, config, sigma, ingest, crc_error=False):
    extra = list(config["registers"]) + [(bx.REG_CFG_INGEST, ingest[0]),
                                         (bx.REG_CFG_RATE, ingest[1])]
    img = te.image_of(code, tables, config["w"], config["c"], sigma, extra)
    if crc_error:
        img.registers = [(a, v ^ 1 if a == bx.REG_CRC_EXPECT else v) for a, v in img.registers]
    return img


class Timeline:
    """Beat cycles of the stimulus, for placing host events."""

    def __init__(self, beats, idle=0):
        self.idle = idle
        self.cycles = sorted(b.cycle for b in beats)
        self.closes = [a for a, b in zip(self.cycles, self.cycles[1:]) if b - a > 24]
        self.closes.append(self.cycles[-1])

        # Any beat can close a round, also inside a burst of rounds whose
        # gaps are too short to be in closes, and so can the IDLE timeout
        # after a pause.
        timeouts = [a + idle + 1 for a, b in zip(self.cycles, self.cycles[1:] + [None])
                    if idle and (b is None or b - a > idle)]
        self.close_events = sorted(set(self.cycles + timeouts))

    def quiet_after(self, cycle, rng):
        """A cycle at or after cycle at least 32 cycles from any beat."""
        for close in self.closes:
            following = [c for c in self.cycles if c > close][:1]
            start = max(cycle, close + 32)
            end = following[0] - 48 if following else start + 400
            if end > start:
                return rng.randint(start, min(end, start + 300))
        return max(cycle, self.cycles[-1] + 64)

    def swap_after(self, cycle, rng):
        """A cycle at or after cycle well clear of every round close."""
        later = [close for close in self.closes if close + 100 >= cycle]
        if later:
            return self.clear_of_closes(later[0] + rng.randint(100, 300))
        return self.clear_of_closes(max(cycle, self.cycles[-1] + 100))

    def clear_of_closes(self, cycle):
        """The first cycle at or after cycle that keeps the SWAP clearances.

        The cycle moves past the latest close event that lies within the
        clearances until none does.
        """
        events = self.close_events
        while True:
            low = bisect.bisect_right(events, cycle - SWAP_CLEAR_AFTER)
            high = bisect.bisect_right(events, cycle + SWAP_CLEAR_BEFORE)
            if low == high:
                return cycle
            cycle = events[high - 1] + SWAP_CLEAR_AFTER


def round_cycles(segment):
    """First and last beat cycle of every round of a segment's stream, None
    for a round without a beat."""
    tags = [(segment["tag_start"] + r) % stim.TAG_MOD for r in range(segment["rounds"])]
    for fault in segment["faults"]:
        if fault.name == "tag_jump":
            tags[fault.round:] = [(t + (fault.value or 5)) % stim.TAG_MOD
                                  for t in tags[fault.round:]]
        elif fault.name == "tag_restart":
            tags[fault.round:] = [(r - fault.round) % stim.TAG_MOD
                                  for r in range(fault.round, len(tags))]
    number = {tag: r for r, tag in enumerate(tags)}
    spans = [None] * len(tags)
    for beat in segment["beats"]:
        r = number.get(stim.split_tuser(beat.tuser)["tag"])
        if r is None:
            continue
        low, high = spans[r] or (beat.cycle, beat.cycle)
        spans[r] = (min(low, beat.cycle), max(high, beat.cycle))
    return spans


def release_of(at, kind, detail):
    """Cycle after which a drain, flush or disable lets new windows form."""
    if kind in ("flush", "disable"):
        return at + detail
    if kind == "backpressure_drain_flush":
        return detail[2] + detail[3]
    return at


def unclosed_spans(segment, idle, gap, events):
    """Cycles from which a window's last round can close other than by a
    beat until that window's record can be offered.

    Window ends are counted for every W and C of the stream from its first
    round, from the rounds around each drain or flush release and past the
    erased rounds of a tag jump within GAP. A fault round that ends a window
    closes by the end of the next round or at the IDLE timeout after it. A
    tag jump or restart round is taken as a window end, and so is every
    fault round after a corrupted or rapid tag, whose numbering is unknown.
    """
    spans = round_cycles(segment)
    cycles = sorted(b.cycle for b in segment["beats"])
    configs = [segment["config"]] + segment["swaps"]
    offer = max(cfg["latency"] for cfg in configs) + OFFER_MARGIN

    # offsets of the window numbering, by the round they take effect from
    changes = []
    for at, kind, detail in events:
        if kind in RESTART_EVENTS and kind != "resize":
            release = release_of(at, kind, detail)
            first = sum(1 for span in spans if span and span[0] <= release)
            changes.append((first - 1, "restart", first))
    for fault in segment["faults"]:
        if fault.name == "tag_jump" and (fault.value or 5) <= gap:
            changes.append((fault.round, "shift", fault.value or 5))
        elif fault.name in ("tag_jump", "tag_restart"):
            changes.append((fault.round - 1, "restart", fault.round))
    changes.sort()
    unknown = min([f.round for f in segment["faults"] if f.name in ("corrupt_tag", "tag_rapid")],
                  default=len(spans))
    forced = {f.round for f in segment["faults"] if f.name in ("tag_jump", "tag_restart")}

    def ends_window(r):
        offsets = {0}
        for round_, change, value in changes:
            if round_ > r:
                break
            if change == "shift":
                offsets = {offset - value for offset in offsets}
            else:
                offsets = {value - 1, value, value + 1}
        return any(r - offset >= cfg["w"] - 1 and (r - offset - cfg["w"] + 1) % cfg["c"] == 0
                   for offset in offsets for cfg in configs)

    result = []
    for r in sorted({f.round for f in segment["faults"] if f.name in UNCLOSED_FAULTS}):
        if r < unknown and r not in forced and not ends_window(r):
            continue
        later = [span[0] for span in spans[r:] if span]
        earliest = min(later) if later else cycles[-1] + 1
        before = [c for c in cycles if c < earliest]
        start = before[-1] if before else earliest
        closing = [span[1] for span in spans[r:r + 2] if span] or [cycles[-1]]
        result.append((start, max(closing) + idle + 1 + offer))
    return result


def overlaps(spans, low, high):
    return any(start - SWAP_CLEAR_BEFORE <= high and low < end for start, end in spans)


def swap_request(timeline, spans, cycle, rng):
    """A SWAP write cycle at or after cycle, clear of every round close and
    outside every span of unclosed_spans."""
    cycle = timeline.swap_after(cycle, rng)
    while True:
        inside = [end for start, end in spans if start - SWAP_CLEAR_BEFORE <= cycle < end]
        if not inside:
            return cycle
        cycle = timeline.clear_of_closes(max(inside))


def draw_stream(rng, code, rounds, sigma, gap, period, long_runs, start):
    """Faults, first tag and retimed beats of one code's stream."""
    faults = draw_faults(rng, rounds, rng.randint(0, 6 if long_runs else 3), gap)
    tag_start = rng.choice([rng.randint(1000, 30000), rng.randint(65500, 65535)])
    if any(f.name == "tag_restart" for f in faults):
        tag_start = rng.randint(1000, 30000)
    flags = rng.random() < 0.2
    source = stim.generate(code, rounds, rng.getrandbits(32), sigma_x=sigma, sigma_z=sigma,
                           faults=faults, round_period=te.PERIOD, start_cycle=start,
                           gap_prob=rng.choice([0.0, 0.0, 0.02]), tag_start=tag_start,
                           clip_rate=0.002 if flags else 0.0,
                           leak_rate=0.002 if flags else 0.0)
    return faults, tag_start, retime(source.beats, rng, period, long_runs)


def draw_segment(rng, name, bounded, bounded_only, long_runs, swap_count, widest, previous=None,
                 window=None):
    """Code, sigma, configuration and swapped configurations of one stream."""
    code, tables, config = draw_config(rng, name, bounded, window, previous, long_runs, widest)
    sigma = round(rng.uniform(0.22, 0.36), 3)
    swaps, last = [], config
    for _ in range(swap_count):
        same_window = ((config["w"], config["c"])
                       if bounded and (rng.random() < 0.7 or bounded_only) else None)
        if same_window is None and not long_runs:
            same_window = rng.choice([None, (config["w"], config["c"])])
        last = draw_config(rng, name, bounded and same_window is not None, same_window, last,
                           long_runs, widest)[2]
        swaps.append(last)
    slowest = max(window_time(cfg) / cfg["c"] for cfg in [config] + swaps)
    return dict(name=name, code=code, tables=tables, config=config, sigma=sigma, swaps=swaps,
                pending=list(swaps), bounded=bounded, period=max(te.PERIOD, int(slowest)))


def resize_window(rng, config, widest):
    """W and C of a new code's stream, both differing from config's."""
    choices = [(w, c) for w in range(3, widest + 1) for c in range(1, w)
               if w != config["w"] and c != config["c"]]
    return rng.choice(choices)


class Host:
    """Host script of one seed, built event by event in time order."""

    def __init__(self, rng, script, ingest, bp, bp_changes, irq_enable, placer):
        self.rng = rng
        self.placer = placer
        self.script = script
        self.ingest = ingest
        self.bp = bp
        self.bp_changes = bp_changes
        self.irq_enable = irq_enable
        self.done = []
        self.swap_kinds = ["load"]
        self.staged = 0
        self.config = None
        self.released = 0

    def now(self):
        return self.script.cycles - self.script.go_at

    def allow_wait(self):
        """Count a window's decode for the poll just written.

        A swap or drain poll waits for the window in decode, which the
        script's cycle count does not include. Counting it keeps later
        events, above all the next SWAP write, near their planned cycles
        instead of drifting onto a round close.
        """
        self.script.cycles += int(window_time(self.config))

    def at_record(self, segment, at):
        """True when an event at cycle at waits for the end of a readout.

        The wait needs a window to start, so it is drawn only while C + 2
        rounds of the stream are still to come, or W + 2 within W rounds of
        a drain or of the release of a flush, after which a window needs W
        new rounds.
        """
        at = max(at, self.now())
        rounds = self.config["c"] + 2
        if at - self.released < self.config["w"] * segment["period"]:
            rounds = self.config["w"] + 2
        return (self.placer.random() < RECORD_SHARE
                and at + rounds * segment["period"] < segment["beats"][-1].cycle)

    def after_readout(self, at):
        """Wait from cycle at for the end of a window's readout and up to
        READOUT_WAIT cycles more."""
        self.script.until(at).poll(bx.REG_STATUS, STATUS_BUSY, STATUS_BUSY)
        self.script.poll(bx.REG_STATUS, STATUS_BUSY, 0)
        self.allow_wait()
        self.script.wait(self.placer.randint(0, READOUT_WAIT))

    def events(self, segment, timeline, times, kinds):
        rng, script = self.rng, self.script
        name, code, sigma = segment["name"], segment["code"], segment["sigma"]
        for at, kind in zip(times, kinds):
            # events that a swap's table writes pushed back are spread again
            if at < self.now() + 40:
                at = self.now() + rng.randint(40, 1500)
            if kind in ("swap", "refused_swap"):
                if not segment["pending"]:
                    continue
                cfg = segment["pending"].pop(0)
                _, new_tables = code_tables(name, cfg["w"], cfg["c"])
                other = image_for(name, code, new_tables, cfg, sigma, self.ingest,
                                  crc_error=kind == "refused_swap")
                self.swap(at, timeline, other, kind, cfg, segment)
            elif kind == "refused_resize":
                # another code staged without FLUSH, refused as a size change
                other_name = rng.choice([n for n in CODES if n != name])
                other_code, other_tables, cfg = draw_config(rng, other_name, False,
                                                            long_runs=False, widest=4)
                other = image_for(other_name, other_code, other_tables, cfg,
                                  round(rng.uniform(0.22, 0.36), 3), self.ingest)
                self.swap(at, timeline, other, kind, dict(cfg, code=other_name), segment)
            elif kind == "read_static":
                script.until(at).read(rng.choice(STATIC_REGISTERS))
                self.done.append((at, kind, None))
            elif kind == "read_timed":
                script.until(at).peek(rng.choice(TIMED_REGISTERS))
                self.done.append((at, kind, None))
            elif kind == "read_counter":
                at = timeline.quiet_after(at, rng)
                script.until(at).peek(COUNTER[rng.choice(STREAM_COUNTERS)])
                self.done.append((at, kind, None))
            elif kind == "clear_counter":
                at = timeline.quiet_after(at, rng)
                target = rng.choice(STREAM_COUNTERS)
                script.until(at).reg(COUNTER[target], rng.getrandbits(32))
                script.reg(bx.REG_IRQ_STATUS, STREAM_BITS & rng.getrandbits(20))
                script.peek(COUNTER[target]).peek(bx.REG_IRQ_STATUS)
                self.done.append((at, kind, target))
            # DRAIN and FLUSH never share a write, whose interrupt outcome is open
            elif kind == "drain":
                script.until(at).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
                script.peek(bx.REG_CTRL)
                self.released = self.now()
                self.done.append((at, kind, None))
            elif kind in ("flush", "disable"):
                hold = rng.randint(20, 3000)
                value = CTRL_ENABLE | CTRL_FLUSH if kind == "flush" else 0
                if self.at_record(segment, at):
                    self.after_readout(at)
                    script.reg(bx.REG_CTRL, value).peek(bx.REG_STATUS).wait(hold)
                    at = self.now() - hold
                else:
                    script.until(at).reg(bx.REG_CTRL, value).peek(bx.REG_STATUS)
                    script.until(at + hold)
                script.reg(bx.REG_CTRL, CTRL_ENABLE)
                self.released = max(at + hold, self.now())
                self.done.append((at, kind, hold))
            elif kind == "table_read":
                select = rng.choice(list(TABLE_WORDS) + [7])
                words = TABLE_WORDS.get(select, 16)
                word = rng.randrange(words + 8) if rng.random() < 0.1 else rng.randrange(words)
                address = image.table_address(rng.randint(0, 1), select, min(word, 4095),
                                              copy=rng.randint(0, 1))
                script.until(at).table_read(address)
                self.done.append((at, kind, address))
            elif kind == "crc":
                script.until(at).read(bx.REG_CRC_VALUE)
                script.reg(bx.REG_CTRL, CTRL_ENABLE | te.CTRL_CRC_CLEAR)
                script.read(bx.REG_CRC_VALUE)
                self.done.append((at, kind, None))
            elif kind == "backpressure" and self.bp_changes:
                percent = rng.choice([0, rng.randint(5, 70)])
                script.until(at).backpressure(percent)
                self.bp = percent
                self.done.append((at, kind, percent))
            elif kind == "backpressure_drain_flush" and self.bp_changes:
                self.drain_flush_under_backpressure(at)
            elif kind == "irq_enable":
                self.irq_enable = rng.getrandbits(20)
                script.until(at).reg(bx.REG_IRQ_ENABLE, self.irq_enable)
                script.peek(bx.REG_IRQ_STATUS)
                self.done.append((at, kind, self.irq_enable))

    def swap(self, at, timeline, img, kind, cfg, segment):
        script = self.script
        script.until(at)
        script.stage(img)
        self.staged += 1
        spans = unclosed_spans(segment, timeline.idle, self.ingest[0] & 0xF, self.done)
        horizon = (self.config["w"] + 2) * segment["period"]
        if self.at_record(segment, self.now() + 300) \
                and not overlaps(spans, self.now() + 300, self.now() + 300 + horizon):
            self.after_readout(self.now() + 300)
            request = self.now()
        else:
            request = swap_request(timeline, spans, self.now() + 300, self.rng)
            script.until(request)
        script.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP)
        script.poll(bx.REG_CTRL, CTRL_SWAP, 0)
        self.allow_wait()
        script.peek(bx.REG_STATUS)
        if kind == "swap":
            self.config = cfg
        self.swap_kinds.append(kind)
        self.done.append((request, kind, {k: v for k, v in cfg.items() if k != "registers"}))

    def drain_flush_under_backpressure(self, at):
        """Heavy backpressure, then a drain and a flush while it lasts."""
        rng, script = self.rng, self.script
        percent = rng.randint(50, 90)
        script.until(at).backpressure(percent)
        drain = at + rng.randint(100, 1500)
        script.until(drain).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
        script.peek(bx.REG_CTRL)
        flush = drain + rng.randint(200, 3000)
        hold = rng.randint(20, 2000)
        script.until(flush).reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH)
        script.peek(bx.REG_STATUS)
        script.until(flush + hold).reg(bx.REG_CTRL, CTRL_ENABLE)
        self.bp = rng.choice([0, self.bp])
        script.backpressure(self.bp)
        self.released = max(flush + hold, self.now())
        self.done.append((at, "backpressure_drain_flush", (percent, drain, flush, hold)))

    def resize(self, at, segment, drain_first):
        """Swap to another code, noise table, W and C under FLUSH (section 9.5)."""
        rng, script = self.rng, self.script
        script.until(at)
        if drain_first:
            script.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)
            script.poll(bx.REG_CTRL, CTRL_DRAIN, 0)
            self.allow_wait()
        img = image_for(segment["name"], segment["code"], segment["tables"],
                        segment["config"], segment["sigma"], self.ingest)
        script.stage(img)
        self.staged += 1
        script.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH)
        script.reg(bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH | CTRL_SWAP)
        script.poll(bx.REG_CTRL, CTRL_SWAP, 0).peek(bx.REG_STATUS)
        script.wait(rng.randint(20, 500))
        script.reg(bx.REG_CTRL, CTRL_ENABLE)
        self.released = self.now()
        self.config = segment["config"]
        self.swap_kinds.append("resize")
        self.done.append((at, "resize", dict(code=segment["name"], sigma=segment["sigma"],
                                             drain_first=drain_first,
                                             **{k: v for k, v in segment["config"].items()
                                                if k != "registers"})))


@functools.lru_cache(maxsize=None)
def draw(seed, long_runs=False, bounded_only=False):
    """Configuration, stimulus and host script of one seed.

    ``bounded_only`` takes the bounded configuration with the output ready,
    after the same draws as any other seed. An unbounded run may change its
    code, noise table, W and C at once by a swap under FLUSH, after which a
    stream of the new code follows.
    """
    rng = random.Random(seed)
    name = rng.choice(CODES)
    bounded = name == "gross" and rng.random() < 0.5
    if bounded_only:
        name, bounded = "gross", True
    resize = not bounded_only and rng.random() < RESIZE_SHARE
    widest = RESIZE_SHORT_W if resize and not long_runs else 12
    if resize and not long_runs:
        bounded = False
    ingest = draw_ingest(rng)
    gap = ingest[0] & 0xF
    idle = (ingest[0] >> 8) & 0xFFFF
    bp = 0 if rng.random() < 0.5 else rng.randint(5, 60)
    bp_changes = bp > 0 or rng.random() < 0.3
    if bounded_only:
        bp, bp_changes = 0, False

    # The first stream and, after a code change, the second. Swaps within a
    # stream keep its code and noise table, so only the window that first
    # uses them depends on the swap point.
    swap_total = 4 if long_runs else 0 if resize else 1
    first_swaps = rng.randint(0, swap_total) if resize else swap_total
    segments = [draw_segment(rng, name, bounded, bounded_only, long_runs, first_swaps, widest)]
    if resize:
        other = rng.choice([n for n in CODES if n != name])
        window = resize_window(rng, segments[0]["config"], widest)
        segments.append(draw_segment(rng, other, False, False, long_runs,
                                     swap_total - first_swaps, widest,
                                     segments[0]["config"], window))

    # A short stream cannot fill the ring, so its rounds come at about
    # PERIOD and its windows may queue behind slow ones.
    total = rng.randint(*(LONG_ROUNDS if long_runs else ROUNDS))
    for segment in segments:
        if not long_runs:
            segment["period"] = te.PERIOD
        w = max([segment["config"]["w"]] + [cfg["w"] for cfg in segment["swaps"]])
        cycles = (LONG_STREAM_CYCLES if long_runs else CI_STREAM_CYCLES) // len(segments)
        segment["rounds"] = max(w + 2, 6, min(total // len(segments),
                                              cycles // segment["period"]))

    first = segments[0]
    faults, tag_start, beats = draw_stream(rng, first["code"], first["rounds"], first["sigma"],
                                           gap, first["period"], long_runs, START)
    first.update(faults=faults, tag_start=tag_start, beats=beats)

    img = image_for(name, first["code"], first["tables"], first["config"], first["sigma"],
                    ingest)
    script = te.Script().start(img)
    host = Host(rng, script, ingest, bp, bp_changes, rng.getrandbits(20),
                random.Random(f"record offers {seed}"))
    host.config = first["config"]
    script.reg(bx.REG_IRQ_ENABLE, host.irq_enable)

    # events at increasing times over each stream, every run with a swap and a drain
    count = rng.randint(*(20, 40) if long_runs else (6, 10))
    counts = [count] if not resize else [max(2, count // 2), max(2, count - count // 2)]
    kinds_all = []
    for segment, share in zip(segments, counts):
        kinds_all.append(rng.choices(list(EVENTS), weights=list(EVENTS.values()), k=share))
    for segment, kinds in zip(segments, kinds_all):
        if segment["swaps"] and "swap" not in kinds:
            kinds[rng.randrange(len(kinds))] = "swap"
    if not any("drain" in kinds for kinds in kinds_all):
        kinds = kinds_all[rng.randrange(len(kinds_all))]
        kinds[rng.choice([i for i, kind in enumerate(kinds) if kind != "swap"] or [0])] = "drain"

    beats_all = list(beats)
    timeline = Timeline(beats_all, idle)
    end = beats[-1].cycle
    times = sorted(rng.randint(200, end) for _ in kinds_all[0])
    host.events(first, timeline, times, kinds_all[0])

    if resize:
        second = segments[1]
        at = max(end + rng.randint(200, 3000 if long_runs else 1000), host.now() + 100)
        drain_first = rng.random() < 0.6
        host.resize(at, second, drain_first)

        start = max(end + 1500, host.now() + RESIZE_PAUSE)
        faults2, tag_start2, beats2 = draw_stream(rng, second["code"], second["rounds"],
                                                  second["sigma"], gap, second["period"],
                                                  long_runs, start)
        second.update(faults=faults2, tag_start=tag_start2, beats=beats2)
        beats_all += beats2
        timeline = Timeline(beats_all, idle)
        times = sorted(rng.randint(beats2[0].cycle + 200, beats2[-1].cycle)
                       for _ in kinds_all[1])
        host.events(second, timeline, times, kinds_all[1])

    script.finish()
    for addr in FINAL_EXTRA:
        script.read(addr)
    end = beats_all[-1].cycle
    max_cycles = (max(script.cycles, script.go_at + end)
                  + (3 + 2 * host.staged) * max(BOUND, max_latency(segments)) + 20000)
    summary = dict(code=name, bounded=bounded, resize=resize,
                   rounds=[s["rounds"] for s in segments],
                   period=[s["period"] for s in segments], bp=bp, bp_changes=bp_changes,
                   ingest=ingest, idle=idle,
                   streams=[dict(code=s["name"], sigma=s["sigma"], tag_start=s["tag_start"],
                                 faults=[(f.name, f.round) for f in s["faults"]],
                                 config={k: v for k, v in s["config"].items()
                                         if k != "registers"})
                            for s in segments],
                   swaps=host.swap_kinds,
                   events=[(at, kind) for at, kind, _ in host.done])
    codes_by_size = {(s["code"].n, s["code"].h(0).shape[0], s["code"].h(1).shape[0]): s["code"]
                     for s in segments}
    plan_name = f"random_{seed}" + ("_bounded" if bounded_only else "")
    return te.Plan(plan_name, script, beats_all, bp=bp, seed=seed, max_cycles=max_cycles,
                   extra=dict(summary=summary, codes=codes_by_size, idle=idle,
                              swap_kinds=host.swap_kinds))


def max_latency(segments):
    return max(cfg["latency"] for s in segments for cfg in [s["config"]] + s["swaps"])


# =============================================================================
# Ring overflow
# =============================================================================

# Cycles on either side of a head change in which tol_ingest may decide a
# round with the head before or after it
HEAD_MARGIN = 4
# Cycles per waiting overflowed round to enter once slots are free
ENTRY_CYCLES = 3


class RingRule:
    """Overflow of interface section 4.6, as the model's overflow hook.

    A round overflows while earlier overflowed rounds still wait, or when the
    ring already holds RING_ROUNDS rounds from its head on. The head moves
    to a window's first round when that window has loaded, or to the last
    round of a final window, and its cycles come from the H lines of tb_top.
    A round decided within the margins of a head change is an open outcome
    and is listed in ``open``.
    """

    def __init__(self, log, span):
        self.heads = [(cycle, head) for cycle, head in log.heads if te.inside(cycle, span)]
        self.model = None
        self.stream = None
        self.waiting = []
        self.since = None
        self.open = []

    def head(self, cycle):
        value = 0
        for at, head in self.heads:
            if at > cycle:
                break
            value = head
        return value

    def full(self, number, cycle):
        return number - self.head(cycle) >= te.RING_ROUNDS

    def __call__(self, stream, number):
        cycle = self.model.now
        if stream != self.stream:
            self.stream, self.waiting = stream, []

        # waiting rounds enter once a head change leaves room for all of them
        if self.waiting:
            moves = [(at, head) for at, head in self.heads
                     if self.since < at <= cycle + HEAD_MARGIN
                     and self.waiting[-1] - head < te.RING_ROUNDS]
            if moves:
                entered = moves[0][0] + ENTRY_CYCLES * len(self.waiting) + HEAD_MARGIN
                if cycle < entered:
                    self.open.append((stream, number, cycle, moves[0][0]))
                else:
                    self.waiting = []

        if self.waiting:
            overflow = True
        else:
            overflow = self.full(number, cycle)
            if overflow != self.full(number, cycle - HEAD_MARGIN) \
                    or overflow != self.full(number, cycle + HEAD_MARGIN):
                near = [at for at, _ in self.heads if abs(at - cycle) <= HEAD_MARGIN]
                self.open.append((stream, number, cycle, near[0] if near else None))
        if overflow:
            self.waiting.append(number)
            self.since = cycle
        return overflow


def check_ring(outcome):
    """Open overflow outcomes, and head changes that section 4.6 forbids.

    The head may move to a window's first round, or to the last round of a
    final window, only after the close of the window's last round and before
    its record's first beat.
    """
    log = outcome.log
    firsts = {}
    for _, _, record, view, _ in outcome.matched:
        firsts[(view.stream, view.number)] = record.first
    for model, span in zip(outcome.models, te.segments(log)):
        rule = getattr(model, "ring_rule", None)
        if rule is None:
            continue
        for stream, number, cycle, near in rule.open:
            outcome.fail(f"{outcome.name}: round {number} of stream {stream} was created in "
                         f"cycle {cycle} beside a ring head change in cycle {near}, where "
                         f"its overflow is open (draw collision)")
        starts = [s.start for s in model.all_streams]
        for at, head in rule.heads:
            if head == 0:
                continue
            stream = max((i for i, start in enumerate(starts) if start <= at), default=None)
            views = [v for v in model.started if v.stream == stream
                     and (v.first + v.length - 1 if v.final else v.first) == head]
            if not views:
                outcome.fail(f"{outcome.name}: ring head moved to round {head} in cycle {at}, "
                             f"where no window of stream {stream} starts")
                continue
            view = views[0]
            rounds = model.all_streams[stream].rounds
            closed = getattr(rounds[view.first + view.length - 1], "closed_at", None)
            first = firsts.get((view.stream, view.number))
            if closed is None or at <= closed or (first is not None and at >= first):
                outcome.fail(f"{outcome.name}: ring head moved to round {head} in cycle {at}, "
                             f"outside the close of window {view.number}'s last round "
                             f"({closed}) and its record's first beat ({first})")


# =============================================================================
# Replay
# =============================================================================

class RandomModel(top_osd.ObservedModel):
    """ObservedModel that hands windows over at the cycles seen at the ports.

    ``record_starts`` lists the first offers of the records of each first
    tag. A window is held until FLUSH_KEEPS + 1 cycles before the first of
    them at or after its start, so a FLUSH write abandons exactly the
    windows whose record was not offered by FLUSH_KEEPS cycles after it
    (section 11.2), and a window of a later stream that starts with the
    same tag as an abandoned one still waits for its own record.

    A swap goes before or after each window by the cycles of section 9.5
    (swap_side), not by the model's own window timing. A pending swap that
    the rule puts after the next window waits for that window, and a window
    that the next SWAP write reaches waits for that write. Cases that the
    rule leaves open are listed in ``open_swaps``. ``design_ends`` are the
    CTRL reads that show a pending swap ended (topenv.swap_ends). The
    design can end a swap before the record of the window in decode offers
    its first beat, so the model performs it there, and an end before a
    window that the rule puts ahead of the swap goes to ``early_ends``.
    """

    def __init__(self, record_starts, swap_writes=(), design_ends=(), stops=(), lasts=None,
                 **options):
        self.swap_writes = sorted(swap_writes)
        self.design_ends = sorted(design_ends)
        self.stops = sorted(stops)
        self.lasts = lasts or {}
        super().__init__(record_starts, **options)

    def reset(self):
        super().reset()
        self.swaps = []
        self.swap_seen = 0
        self.swap_requested = None
        self.end_index = 0
        self.last_offer = {}
        self.open_swaps = []
        self.early_ends = []
        self.open_drains = []
        self.in_beat = False
        self.final_leaving = None
        self.drain_left = None

    def apply(self, txn):
        while self.end_index < len(self.design_ends) \
                and self.design_ends[self.end_index] <= txn.cycle:
            cycle = self.design_ends[self.end_index]
            self.end_index += 1
            if cycle < self.now:
                continue
            self._advance(cycle)
            self.now = cycle
            if self.swap_pending and not self.swap_performed and self.busy_until is not None:
                self._end_swap(cycle)
        super().apply(txn)

    # A drain completes when its final record has left (section 5.3), not at
    # the hand-over of its window, so a DRAIN written while that record
    # leaves still has no effect.
    def _window_done(self, reschedule=True):
        _, view, final, _ = self.in_flight
        if final:
            last = getattr(view, "record_last", None)
            self.final_leaving = last if last is not None else 1 << 60
        super()._window_done(reschedule)
        self.final_leaving = None

    def _drain_done(self, stream):
        if self.final_leaving is None:
            super()._drain_done(stream)
            return
        stream.drain_point = None
        self.drain_left = (stream, self.final_leaving)

    def _advance(self, cycle):
        super()._advance(cycle)
        self._drain_left(cycle)

    def _drain_left(self, cycle):
        if self.drain_left is None:
            return
        stream, last = self.drain_left
        if not self.drain_pending or stream is not self.stream:
            self.drain_left = None
        elif last < cycle:
            self.drain_left = None
            saved = self.now
            self.now = max(saved, last)
            super()._drain_done(stream)
            self.now = saved

    # A round closed while a beat is handled, by that beat or by the next
    # round opening at it, carries the beat's cycle for section 9.5. Erased
    # rounds are taken as closed other than by a beat.
    def _beat(self, txn):
        self.in_beat = True
        super()._beat(txn)
        self.in_beat = False

    def _close(self, round_):
        if not round_.closed:
            round_.beat_close = self.now if self.in_beat and not round_.erased else None
        super()._close(round_)

    def _end_swap(self, cycle):
        stream = self.stream
        spec = self._next_window() if stream is not None and self.running() else None
        if spec is not None and self._decide(stream, spec, self.swap_requested) == "after":
            self.early_ends.append((self.swap_requested, cycle, stream.number, stream.window))
            return
        self._perform_swap()

    def _offer(self, tag, stream):
        # An offer before the stream started is a record of an earlier stream
        # that repeated the tag, so it never stands for a window of this one.
        starts = [offer for offer in self.record_starts.get(tag, []) if offer >= stream.start]
        later = [offer for offer in starts if offer >= self.now]
        return (later[0] if later else None), bool(starts)

    def _cycles(self, stream_number, window):
        view = self.in_flight[1]
        offer, known = self._offer(view.tags[0] if view.tags else None, self.in_flight[3])
        if offer is None:
            return 0 if known else 1 << 30
        view.offer = offer
        view.record_last = self.lasts.get(offer)
        self.last_offer[stream_number] = (view.number, offer)
        return max(offer - FLUSH_KEEPS - 1 - self.now, 0)

    def _ctrl(self, value):
        stopping = value & CTRL_FLUSH or not value & CTRL_ENABLE
        if self.drain_left is not None and (value & CTRL_DRAIN or stopping) \
                and self.drain_left[1] <= self.now <= self.drain_left[1] + DRAIN_OPEN:
            self.open_drains.append((self.now, value, self.drain_left[1]))
        if value & CTRL_SWAP:
            self.swap_seen += 1
            if not self.swap_pending:
                self.swap_requested = self.now
        super()._ctrl(value)

    def _schedule(self):
        while self.busy_until is None:
            stream = self.stream
            live = stream is not None and self.running()
            pending = self.swap_pending and not self.swap_performed
            if live and stream.drain_point is not None \
                    and stream.drain_point + 1 == stream.next_first:
                if pending:
                    self._perform_swap()
                else:
                    self._drain_done(stream)
                continue
            spec = self._next_window() if live else None
            if pending:
                if spec is None or self._decide(stream, spec, self.swap_requested) != "after":
                    self._perform_swap()
                    continue
            elif spec is not None and self.swap_seen < len(self.swap_writes):
                if self._decide(stream, spec, self.swap_writes[self.swap_seen]) == "before":
                    return
            if spec is None:
                return
            self._start_window(stream, *spec)

    def _decide(self, stream, spec, request):
        side, reason = self.swap_side(stream, spec, request)
        if side == "open":
            entry = (request, stream.number, stream.window, reason)
            if entry not in self.open_swaps:
                self.open_swaps.append(entry)
        return side

    def swap_side(self, stream, spec, request):
        """("before", "after" or "open", reason) of a SWAP write accepted in
        cycle request against the window that spec starts (section 9.5)."""
        first, length, _, final = spec
        rounds = stream.rounds[first:first + length]
        last = rounds[-1]
        previous = self.last_offer.get(stream.number)
        if previous is not None and previous[0] != stream.window - 1:
            previous = None
        own, _ = self._offer(rounds[0].tag, stream)
        if own is not None and request >= own:
            return "after", None
        if any(self.now <= stop <= request for stop in self.stops):
            return "after", None
        reach = te.swap_before_offer(self.config.n, max(self.config.k))
        if previous is not None and request <= previous[1] - reach:
            return "before", None
        if final:
            drain = stream.drain_cycle
            if request < drain:
                return "before", None
            if not any(r.overflow for r in rounds) and request > drain + FINAL_AFTER_REQUEST \
                    and (previous is None or request > previous[1] + FINAL_AFTER_OFFER):
                return "after", None
            return "open", f"the final window of the drain requested in cycle {drain}"
        close = getattr(last, "beat_close", None)
        if close is not None:
            if request <= close + SWAP_AFTER_CLOSE:
                return "before", None
            if request <= close + SWAP_OPEN_AFTER_CLOSE:
                return "open", f"round {last.number} closed by its beat in cycle {close}"
            return "after", None
        closed = getattr(last, "closed_at", None)
        if closed is not None and request < closed and not last.overflow:
            return "before", None
        return "open", f"round {last.number} closed other than by a beat in cycle {closed}"

    def _perform_swap(self):
        before = (self.config.n, self.config.m) if self.config else None
        flush = self.flush
        super()._perform_swap()
        self.swaps.append(dict(cycle=self.now, accepted=not self.swap_refused,
                               refusal=self.refusal if self.swap_refused else 0, flush=flush,
                               before=before, after=(self.config.n, self.config.m)
                               if self.config else None))


def observed_replay(log, span, timed=False, passes=6, **hooks):
    """Replay on the model that hands windows over at the ports' cycles.

    Budget-limited windows take their iteration and restart counts from the
    design (topenv.design_budget) and their OSD starts (topenv.osd_starts),
    repeated until both settle. Without an overflow hook, rounds overflow by
    RingRule. A log with fewer record offers than records leaves the
    hand-over undecided, which ``handover_problems`` names.
    """
    records = te.records_in(log, span)
    offers = [cycle for cycle in log.offers if te.inside(cycle, span)]
    problems = []
    if len(offers) < len(records):
        problems.append(f"{len(records)} records but {len(offers)} record offers logged")
    starts, lasts = {}, {}
    for record, offer in zip(records, offers):
        lasts[offer] = record.last
        if offer > record.first:
            problems.append(f"a record offered in cycle {offer} after its first beat was "
                            f"taken in cycle {record.first}")
        starts.setdefault(te.header(record.beats)["tag"], []).append(offer)
    writes = [(cycle, value) for cycle, value in ctrl_writes(log) if te.inside(cycle, span)]
    swaps = [cycle for cycle, value in writes if value & CTRL_SWAP]
    stops = [cycle for cycle, value in writes if value & CTRL_FLUSH or not value & CTRL_ENABLE]
    ends = te.swap_ends(log, span)
    dut = [r for r in records if r.complete]
    wanted_last, fits = {}, {}
    model = None
    for _ in range(passes):
        budget = {key: tuple(None if value is None else te.design_budget(*value)
                             for value in pair)
                  for key, pair in wanted_last.items()}
        model = RandomModel(starts, swap_writes=swaps, design_ends=ends, stops=stops, lasts=lasts,
                            budget=budget or None, osd_fits=fits or None, **hooks)
        model.handover_problems = problems
        if "overflow" not in hooks:
            model.ring_rule = RingRule(log, span)
            model.ring_rule.model = model
            model.overflow = model.ring_rule
        model.run(te.transactions(log, span))
        end = span[1] if span[1] is not None else log.done["cycle"]
        model.finish(max(model.now, end - 1))
        wanted, limited = te.budget_from_design(dut, model.windows)
        if wanted == wanted_last and limited == fits:
            break
        wanted_last, fits = wanted, limited
    return model, wanted_last


# =============================================================================
# Checks
# =============================================================================

def ctrl_writes(log):
    return [(w[0], w[2]) for w in log.reg_writes
            if w[1] == bx.REG_CTRL and w[3] & 1 and w[4] == te.OKAY]


def check_collisions(outcome, plan):
    """Fail a SWAP write whose side of a window section 9.5 leaves open.

    The model decides every flush and every other swap from the cycles at
    the ports (RandomModel). A SWAP write that falls in an open case is a
    draw collision, a log without the record offers leaves every hand-over
    undecided, and a swap that the design ended before a window that the
    rule puts ahead of it is a fault of the design.
    """
    for model in outcome.models:
        for problem in getattr(model, "handover_problems", []):
            outcome.fail(f"{outcome.name}: {problem}, so no flush or swap can be decided")
        for request, stream, number, reason in getattr(model, "open_swaps", []):
            outcome.fail(f"{outcome.name}: the draw placed a SWAP write in cycle {request}, "
                         f"where section 9.5 leaves open whether it comes before window "
                         f"{number} of stream {stream} ({reason}) (draw collision)")
        for cycle, value, last in getattr(model, "open_drains", []):
            outcome.fail(f"{outcome.name}: the draw placed CTRL {value:02x} in cycle {cycle}, "
                         f"where the drain whose final record left in cycle {last} may be "
                         f"pending or completed (draw collision)")
        for request, cycle, stream, number in getattr(model, "early_ends", []):
            outcome.fail(f"{outcome.name}: the swap requested in cycle {request} had ended by "
                         f"the CTRL read in cycle {cycle}, before window {number} of stream "
                         f"{stream} started, but section 9.5 puts that window first")


def check_plan(outcome, plan):
    """Every swap the draw planned had its planned outcome in the model.

    A load or swap is accepted, a refused swap fails its CRC (REFUSAL 1), a
    refused code change is refused as a size change without FLUSH (REFUSAL
    3, section 9.5) and a code change under FLUSH is accepted with a new N
    or M. The design is held to the same swaps by the record and register
    comparison, so this check keeps the draw honest.
    """
    kinds = plan.extra.get("swap_kinds")
    if kinds is None or not outcome.models:
        return 0
    performed = [swap for model in outcome.models for swap in getattr(model, "swaps", [])]
    if len(performed) != len(kinds):
        outcome.fail(f"{outcome.name}: the draw planned {len(kinds)} swaps ({', '.join(kinds)}), "
                     f"the model performed {len(performed)}")
        return 0
    for number, (kind, swap) in enumerate(zip(kinds, performed)):
        if kind in ("load", "swap"):
            wanted = swap["accepted"]
        elif kind == "refused_swap":
            wanted = not swap["accepted"] and swap["refusal"] == bx.REFUSE_CRC
        elif kind == "refused_resize":
            wanted = not swap["accepted"] and swap["refusal"] == bx.REFUSE_CHANGE
        else:
            wanted = swap["accepted"] and swap["flush"] and swap["before"] != swap["after"]
        if not wanted:
            outcome.fail(f"{outcome.name}: planned {kind} (swap {number}) came out as {swap}")
    return len(kinds)


def bounded_config(cfg):
    """True when section 6.6 bounds the latency of windows of cfg."""
    return (cfg.n == 144 and cfg.m == (72, 72) and (cfg.w, cfg.c) == (12, 6)
            and cfg.decode.cap == 24 and cfg.latency_bound == BOUND
            and cfg.budget_step == 144 and cfg.budget_tail == 160
            and cfg.cost_iter == 144 and cfg.cost_zero == ZERO_RESET)


def check_bound(outcome, plan):
    """Latency of every window that section 6.6 bounds; returns the count.

    The bound holds with the output ready, so a run with backpressure at
    any time is left out, and otherwise every window whose configuration is
    the bounded one is held to it, also after a code change.
    """
    if plan.extra["summary"]["bp_changes"]:
        return 0
    checked = 0
    for record, view, start in te.deadline_starts(outcome):
        if not bounded_config(getattr(view, "config", None) or outcome.models[0].config):
            continue
        latency = record.last - start
        checked += 1
        if latency > BOUND:
            outcome.fail(f"{outcome.name}: window {view.number} of stream {view.stream} left "
                         f"{latency} cycles after its deadline start {start}, bound {BOUND}")
    return checked


def quiet(log, cycle, idle):
    """True when no beat, table beat or IDLE timeout falls shortly before cycle."""
    before = [b[0] for b in log.beats if b[0] <= cycle]
    if before and cycle - before[-1] <= QUIET:
        return False
    if before and idle and 0 <= cycle - (before[-1] + idle) <= QUIET:
        return False
    for burst in log.table_writes:
        if any(0 <= cycle - c <= QUIET for c, _, _ in burst.beats):
            return False
    return True


def check_timed_reads(outcome, plan):
    """Reads not compared by topenv: record counts, stream counters, levels.

    WINDOWS and the record counters follow the records at the ports and
    may or may not include a record whose last beat was accepted in the
    two cycles before the read. Stream counters are compared with the
    model where no beat arrived shortly before the read.
    """
    log = outcome.log
    if not outcome.models:
        return 0
    model = outcome.models[0]
    modelled = {}
    for cycle, addr, value, resp in model.reads:
        modelled.setdefault((cycle, addr), value)
    records = [r for r in te.records_in(log, (0, None)) if r.complete]
    checked = 0
    for cycle, addr, data, resp, tag in log.logged:
        if tag != "Q":
            continue
        where = f"{outcome.name}: {te.register_name(addr)} read in cycle {cycle}"
        if addr in RECORD_COUNTS:
            count = RECORD_COUNTS[addr]
            low = sum(1 for r in records if r.last <= cycle - 2 and count(te.header(r.beats)))
            high = sum(1 for r in records if r.last <= cycle and count(te.header(r.beats)))
            checked += 1
            if not low <= data <= high:
                outcome.fail(f"{where} gave {data}, the records at the ports give "
                             f"{low}" + (f" to {high}" if high != low else ""))
        elif addr in [COUNTER[n] for n in STREAM_COUNTERS] and quiet(log, cycle,
                                                                      plan.extra["idle"]):
            want = modelled.get((cycle, addr))
            checked += 1
            if want is None or want != data:
                outcome.fail(f"{where} gave {data}, model {want}")
        elif addr == bx.REG_CTRL:
            want = modelled.get((cycle, addr))
            checked += 1
            if want is None or (want ^ data) & (CTRL_ENABLE | CTRL_FLUSH):
                outcome.fail(f"{where} gave {data:02x}, model {want}")
        elif addr == bx.REG_STATUS:
            want = modelled.get((cycle, addr))
            checked += 1
            if want is None or (want ^ data) & 1:
                outcome.fail(f"{where} gave {data:08x}, model TABLES_VALID of {want}")
    return checked


# =============================================================================
# Tests
# =============================================================================

class DrawnBatch(te.Batch):
    """Batch that draws its seeds on a thread of its own.

    A draw compiles the tables of up to five window shapes, which takes
    seconds, so the seeds are drawn in test order beside the simulations
    instead of all before the first one starts.
    """

    def __init__(self, binary, seeds, jobs):
        super().__init__(binary, [], jobs)
        self.lock = threading.Lock()
        self.drawer = threading.Thread(target=self.draw_all, args=(seeds,), daemon=True)
        self.drawer.start()

    def draw_all(self, seeds):
        for seed, long_runs, bounded_only in seeds:
            self.submit(draw(seed, long_runs, bounded_only))

    def submit(self, plan):
        with self.lock:
            return super().submit(plan)


def selected_seeds(request):
    """(seed, long) of every seeded test of this file that the session runs."""
    seeds = []
    for item in request.session.items:
        params = item.callspec.params if hasattr(item, "callspec") else {}
        if item.module is not sys.modules[__name__] or "seed" not in params:
            continue
        long_runs = "long" in item.originalname
        if long_runs and not LONG:
            continue
        key = (params["seed"], long_runs, "bounded" in item.originalname)
        if key not in seeds:
            seeds.append(key)
    return seeds


@pytest.fixture(scope="module")
def sims(request):
    """Build tb_top once and start the simulations of the selected seeds."""
    binary = te.build_top_shared(BUILD)
    batch = DrawnBatch(binary, selected_seeds(request),
                       jobs=int(os.environ.get("TOL_SIM_JOBS", "2")))
    yield batch
    batch.close()


_OUTCOMES = {}


def outcome_of(sims, plan):
    """Outcome of one seed with every check but LATENCY_MAX, made once."""
    if plan.name in _OUTCOMES:
        return _OUTCOMES[plan.name]
    summary = plan.extra["summary"]
    te.note(f"{plan.name}: {summary}")
    log, seconds, problems = sims.submit(plan).result()
    outcome = te.evaluate(plan.name, log, replay=observed_replay)
    outcome.sim_seconds = seconds
    outcome.failures[:0] = [f"{plan.name}: {problem}" for problem in problems]
    check_collisions(outcome, plan)
    check_ring(outcome)
    bounded = check_bound(outcome, plan)
    reads = check_timed_reads(outcome, plan)
    swaps = check_plan(outcome, plan)
    codes = plan.extra.get("codes")

    def code(cfg):
        return codes[(cfg.n,) + tuple(cfg.m)] if codes else plan.extra["code"]

    converged = te.converged_windows_reproduce(outcome, code)
    corrected = te.osd_windows_reproduce(outcome, code)
    restarts = sorted({value for _, _, record, _, _ in outcome.matched
                       for value in restart_counts(record)})
    if not outcome.matched:
        outcome.fail(f"{plan.name}: no record was compared")
    te.note(f"{outcome.summary()}; {bounded} windows held to the bound, {reads} timed reads "
            f"checked, {swaps} planned swaps, {converged} converged and {corrected} "
            f"OSD-corrected window types checked over GF(2), restart counts {restarts}")
    te.save_summary(outcome, dict(draw=summary, bounded=bounded, timed_reads=reads,
                                  swaps=swaps, converged=converged, corrected=corrected,
                                  restarts=restarts))
    _OUTCOMES[plan.name] = outcome
    return outcome


def restart_counts(record):
    h = te.header(record.beats)
    return h["restart_x"], h["restart_z"]


def check_seed(sims, plan):
    outcome = outcome_of(sims, plan)
    assert not outcome.failures, outcome.report()


def check_latency_register(sims, plan):
    """LATENCY_MAX at the end within the range its windows allow."""
    outcome = outcome_of(sims, plan)
    low, high = te.latency_register_range(outcome)
    assert low is not None and outcome.log.done, f"{plan.name}: no window to measure"
    seen = outcome.last_read(bx.REG_LATENCY_MAX)
    assert low <= seen <= high, (f"{plan.name}: LATENCY_MAX reads {seen}, the windows allow "
                                 f"{low} to {high}")


@pytest.mark.parametrize("seed", SEEDS)
def test_random(sims, seed):
    check_seed(sims, draw(seed))


@pytest.mark.parametrize("seed", SEEDS)
def test_random_latency_max(sims, seed):
    check_latency_register(sims, draw(seed))


@pytest.mark.skipif(not LONG, reason="random runs of longer streams, set TOL_LONG=1")
@pytest.mark.parametrize("seed", LONG_RANGE)
def test_random_long(sims, seed):
    check_seed(sims, draw(seed, True))


@pytest.mark.skipif(not LONG, reason="random runs of longer streams, set TOL_LONG=1")
@pytest.mark.parametrize("seed", LONG_RANGE)
def test_random_long_latency_max(sims, seed):
    check_latency_register(sims, draw(seed, True))


@pytest.mark.skipif(not LONG, reason="random runs of longer streams, set TOL_LONG=1")
@pytest.mark.parametrize("seed", BOUNDED_RANGE)
def test_random_long_bounded(sims, seed):
    check_seed(sims, draw(seed, True, True))


@pytest.mark.skipif(not LONG, reason="random runs of longer streams, set TOL_LONG=1")
@pytest.mark.parametrize("seed", BOUNDED_RANGE)
def test_random_long_bounded_latency_max(sims, seed):
    check_latency_register(sims, draw(seed, True, True))


# A drain during round 11 makes rounds 0 to 11 a final window. Once it has
# loaded, the ring keeps only round 11 of it, for window 1's detectors, so
# rounds 12 to 34 enter while it decodes, round 34 into the slot of round 10,
# and round 35 finds the ring full and waits for window 1's load. The rounds
# from 12 on follow each other at the spacing below, which the bucket of
# AFTER_FINAL_RATE allows, and no latency bound or backlog budget shortens
# the final window.
AFTER_FINAL = dict(rounds=36, drain_round=11, drain_beat=20, fast_round=12, fast_after=300,
                   spacing=60, overflowed=[35])
AFTER_FINAL_RATE = 64 | (15 << 16)


@functools.lru_cache(maxsize=None)
def plan_overflow_after_final():
    w = AFTER_FINAL
    extra = [(bx.REG_CFG_RATE, AFTER_FINAL_RATE), (bx.REG_CFG_LATENCY, 0xFFFF),
             (bx.REG_CFG_BUDGET, 0)]
    img = te.make_image("gross", 12, 6, 0.30, extra)
    source = te.stream("gross", w["rounds"], stim.SEEDS["nominal"], 0.30)
    per_round = len(source.beats) // w["rounds"]
    drain = source.beats[w["drain_round"] * per_round + w["drain_beat"]].cycle + 1
    beats = []
    for i, b in enumerate(source.beats):
        number = i // per_round
        if number >= w["fast_round"]:
            first = drain + w["fast_after"] + (number - w["fast_round"]) * w["spacing"]
            b = stim.Beat(b.cycle - source.beats[number * per_round].cycle + first, b.tdata,
                          b.tuser, b.tlast)
        beats.append(b)
    script = te.Script().start(img)
    script.drain(drain)
    script.peek(bx.REG_CTRL)
    # the closing drain only after the first has ended with the final record
    script.until(drain + 2 * BOUND)
    script.finish()
    summary = dict(code="gross", bp_changes=False)
    return te.Plan("random_overflow_after_final", script, beats,
                   max_cycles=script.go_at + drain + 8 * BOUND + 20000,
                   extra=dict(summary=summary, code=te.code_of("gross"), idle=256))


def test_overflow_after_final(sims):
    """A loaded final window keeps only its last round in the ring (section 4.6)."""
    w = AFTER_FINAL
    plan = plan_overflow_after_final()
    outcome = outcome_of(sims, plan)
    model = outcome.models[0] if outcome.models else None
    finals = [v for v in (model.windows if model else []) if v.final]
    if not finals or (finals[0].first, finals[0].length) != (0, 12):
        outcome.fail("the drain did not give a final window of rounds 0 to 11")
    overflowed = [r.number for s in model.all_streams for r in s.rounds
                  if r.overflow] if model else []
    if overflowed != w["overflowed"]:
        outcome.fail(f"model overflowed rounds {overflowed}, expected {w['overflowed']}")
    if outcome.log.done and outcome.last_read(COUNTER["OVERFLOW"]) != len(w["overflowed"]):
        outcome.fail(f"OVERFLOW reads {outcome.last_read(COUNTER['OVERFLOW'])}, expected "
                     f"{len(w['overflowed'])}")

    # the slots of rounds 0 to 10 are free before round 12 arrives
    per_round = len(plan.beats) // w["rounds"]
    seen = outcome.log.beats
    fast = seen[w["fast_round"] * per_round][0] if len(seen) == len(plan.beats) else 0
    heads = [head for at, head in outcome.log.heads if at < fast]
    if not heads or heads[-1] != 11:
        outcome.fail(f"ring head before round {w['fast_round']} is "
                     f"{heads[-1] if heads else None}, expected 11")
    assert not outcome.failures, outcome.report()


def test_checker_catches_each_fault():
    """The checks of this file pass an ideal log and fail each planted fault."""
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 24, stim.SEEDS["nominal"], 0.30)

    def plan_of(kinds=("load",), backpressure=False):
        return te.Plan("random_checker", te.Script(),
                       extra=dict(summary=dict(bp_changes=backpressure, code="gross"), idle=256,
                                  swap_kinds=list(kinds)))

    def outcome_of(change=None, plan=plan_of()):
        log = te.synthetic_log(img, source.beats)
        log.offers = [r.first for r in te.records_in(log, (0, None))]
        last = max(r.last for r in te.records_in(log, (0, None)))
        log.reg_reads.append((last + 2, bx.REG_WINDOWS, 0, te.OKAY))
        log.logged.append((last + 2, bx.REG_WINDOWS, 4, te.OKAY, "Q"))
        if change:
            change(log)
        outcome = te.evaluate("random_checker", log, replay=observed_replay)
        outcome.failures = []
        check_collisions(outcome, plan)
        bounded = check_bound(outcome, plan)
        reads = check_timed_reads(outcome, plan)
        swaps = check_plan(outcome, plan)
        return outcome, bounded, reads, swaps

    ideal, bounded, reads, swaps = outcome_of()
    assert not ideal.failures, ideal.report()
    assert bounded == 4 and reads == 1 and swaps == 1, (bounded, reads, swaps)

    def windows_read(log):
        cycle, addr, value, resp, tag = log.logged[-1]
        log.logged[-1] = (cycle, addr, value - 1, resp, tag)

    def late_record(log):
        log.outputs = [(c + BOUND, d, last) for c, d, last in log.outputs]

    def swap_at_close(log):
        log.reg_writes.append((log.beats[-1][0] + 10, bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP,
                               0xF, te.OKAY))

    for change in (windows_read, late_record, swap_at_close):
        outcome, _, _, _ = outcome_of(change)
        assert outcome.failures, f"planted fault {change.__name__} was not caught"

    # hand-over of flushes and swaps at the boundaries of sections 9.5 and 11.2
    def handover(change, delay=3000):
        log = te.synthetic_log(img, source.beats, delay=delay)
        records = te.records_in(log, (0, None))
        log.offers = [r.first for r in records]
        log.reg_reads, log.logged = [], []
        change(log, records)
        outcome = te.evaluate("random_checker", log, replay=observed_replay)
        check_collisions(outcome, plan_of())
        return outcome

    def differs(outcome, index):
        return [text for text in outcome.failures if f"record {index} (" in text]

    # A FLUSH write held to the end. Record 2 is sent when it is offered up to
    # two cycles after the write, and the final window 3 is abandoned.
    def flush_at(offset):
        def change(log, records):
            log.outputs = [beat for beat in log.outputs if beat[0] <= records[2].last]
            log.offers = log.offers[:3]
            log.reg_writes.append((log.offers[2] - offset, bx.REG_CTRL,
                                   CTRL_ENABLE | CTRL_FLUSH, 0xF, te.OKAY))
        return change

    outcome = handover(flush_at(2))
    assert not outcome.failures, outcome.report()
    outcome = handover(flush_at(3))
    assert any("3 records, model 2" in text for text in outcome.failures), outcome.report()

    # A swap to C 4 staged during the stream, requested after the closing
    # beat of round 23, the last round of window 2. The records of the log
    # come from a run without the swap, so they are the wrong outcome
    # wherever the rule puts the swap before window 2.
    other = te.make_image("gross", 12, 4, 0.30)
    ideal_model = ideal.models[0]
    close = ideal_model.all_streams[0].rounds[23].closing_beat
    assert close is not None and ideal_model.windows[2].last_round == 23

    def swap_at(request, reads=()):
        def change(log, records):
            cycle = log.go + 1
            for address, data, strobe in other.writes:
                log.table_writes.append(te.TableBurst(cycle, address, 0, 3, bx.INCR, 1,
                                                      te.OKAY, [(cycle, data, strobe)]))
                cycle += 1
            for address, value in other.registers:
                log.reg_writes.append((cycle, address, value, 0xF, te.OKAY))
                cycle += 2
            at = request(records)
            log.reg_writes.append((at, bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP, 0xF, te.OKAY))
            for offset, value in reads:
                log.reg_reads.append((at + offset, bx.REG_CTRL, value, te.OKAY))
        return change

    def commits(outcome):
        return [view.config.c for view in outcome.models[0].windows]

    outcome = handover(swap_at(lambda records: close + SWAP_AFTER_CLOSE))
    assert commits(outcome)[2] == 4 and differs(outcome, 2), outcome.report()
    outcome = handover(swap_at(lambda records: close + SWAP_OPEN_AFTER_CLOSE + 1))
    assert commits(outcome)[2:] == [6, 4] and not differs(outcome, 2), outcome.report()
    assert not any("draw collision" in text for text in outcome.failures), outcome.report()
    for open_cycle in (SWAP_AFTER_CLOSE + 1, SWAP_OPEN_AFTER_CLOSE):
        outcome = handover(swap_at(lambda records: close + open_cycle))
        assert any("leaves open whether it comes before window 2" in text
                   for text in outcome.failures), outcome.report()

    # Records 6,000 cycles after their deadline start, so window 2 waits for
    # window 1 and the first offer of record 1 decides
    reach = te.swap_before_offer(te.code_of("gross").n, te.code_of("gross").k)

    def before_offer(records):
        return records[1].first - reach

    def after_offer(records):
        return records[1].first - reach + 1

    outcome = handover(swap_at(before_offer), delay=6000)
    assert commits(outcome)[2] == 4 and differs(outcome, 2), outcome.report()
    outcome = handover(swap_at(after_offer), delay=6000)
    assert commits(outcome)[2:] == [6, 4] and not differs(outcome, 2), outcome.report()
    assert not any("draw collision" in text for text in outcome.failures), outcome.report()

    # a design that ends that swap before window 2 starts
    ended = ((1, CTRL_ENABLE | CTRL_SWAP), (2, CTRL_ENABLE))
    outcome = handover(swap_at(after_offer, ended), delay=6000)
    assert any("before window 2 of stream 0 started" in text
               for text in outcome.failures), outcome.report()

    # code changes at the end of the run, with and without FLUSH
    def code_change(flush):
        def change(log):
            other = te.make_image("bb72", 6, 2, 0.25)
            cycle = log.done["cycle"] + 10
            if flush:
                log.reg_writes.append((cycle, bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH, 0xF,
                                       te.OKAY))
                cycle += 4
            for address, data, strobe in other.writes:
                log.table_writes.append(te.TableBurst(cycle, address, 0, 3, bx.INCR, 1, te.OKAY,
                                                      [(cycle, data, strobe)]))
                cycle += 1
            for address, value in other.registers:
                log.reg_writes.append((cycle, address, value, 0xF, te.OKAY))
                cycle += 2
            swap = CTRL_ENABLE | CTRL_SWAP | (CTRL_FLUSH if flush else 0)
            log.reg_writes += [(cycle, bx.REG_CTRL, swap, 0xF, te.OKAY),
                               (cycle + 100, bx.REG_CTRL, CTRL_ENABLE, 0xF, te.OKAY)]
            log.done["cycle"] = cycle + 110
        return change

    for kind, flush in (("resize", True), ("refused_resize", False)):
        outcome, _, _, swaps = outcome_of(code_change(flush), plan_of(("load", kind)))
        assert not outcome.failures and swaps == 2, outcome.report()
    for kind, flush in (("resize", False), ("refused_resize", True)):
        outcome, _, _, _ = outcome_of(code_change(flush), plan_of(("load", kind)))
        assert any(f"planned {kind}" in text for text in outcome.failures), outcome.report()
    outcome, _, _, _ = outcome_of(plan=plan_of(("load", "swap")))
    assert any("planned 2 swaps" in text for text in outcome.failures), outcome.report()


def test_swap_requests_clear_of_closes():
    """A drawn SWAP write keeps clear of every cycle in which a round can close.

    Rounds 4 to 6 of the stream come as a burst 9, 27 and 30 cycles after
    the round before each, so their closes lie closer together than the
    gaps that separate rounds in Timeline.closes, and IDLE is 256 cycles.
    A round can close at a beat with TLAST, at the first beat of the next
    round and at the IDLE timeout (section 4.4).
    """
    rounds, idle = 10, 256
    source = te.stream("gross", rounds, stim.SEEDS["nominal"], 0.30)
    per_round = len(source.beats) // rounds
    gaps = {4: 9, 5: 27, 6: 30}
    beats, shift = [], 0
    for number in range(rounds):
        chunk = source.beats[number * per_round:(number + 1) * per_round]
        if number in gaps:
            shift = chunk[0].cycle - (beats[-1].cycle + gaps[number])
        beats += [stim.Beat(b.cycle - shift, b.tdata, b.tuser, b.tlast) for b in chunk]

    cycles = [b.cycle for b in beats]
    closes = [b.cycle for b in beats if b.tlast]
    closes += [beats[number * per_round].cycle for number in range(1, rounds)]
    closes += [a + idle + extra for a, b in zip(cycles, cycles[1:] + [None])
               if b is None or b - a > idle for extra in (0, 1)]
    timeline = Timeline(beats, idle)
    rng = random.Random(1)
    for cycle in range(0, cycles[-1] + 400, 7):
        request = timeline.swap_after(cycle, rng)
        near = [close for close in closes if -4 <= request - close <= CLOSE_CLEARANCE]
        assert request >= cycle and not near, (
            f"SWAP write drawn for cycle {cycle} placed in cycle {request}, beside a round "
            f"close in cycle {near[:1]}")


def test_swap_requests_clear_of_unclosed_windows():
    """A drawn SWAP write keeps off a window whose last round is erased
    until that window's record can be offered.

    Round 11 of the stream, the last round of window 0 with W = 12 and C =
    6, is sent after round 12, so it enters as an erased round at the first
    beat of round 12, and the record of window 0 is offered up to BOUND
    cycles later (section 6.6). Round 3 is missing but ends no window, so
    the writes drawn around it are those of swap_after.
    """
    rounds, idle, tag_start = 16, 256, 100
    faults = (stim.Fault("missing", 3), stim.Fault("late", 11, lag=1))
    source = te.stream("gross", rounds, stim.SEEDS["nominal"], 0.30, faults=faults,
                       round_period=te.PERIOD, tag_start=tag_start)
    config = dict(w=12, c=6, latency=BOUND)
    segment = dict(beats=source.beats, faults=faults, rounds=rounds, tag_start=tag_start,
                   config=config, swaps=[])
    timeline = Timeline(source.beats, idle)
    spans = unclosed_spans(segment, idle, 8, [])

    def cycles_of(number):
        tag = tag_start + number
        return [b.cycle for b in source.beats if stim.split_tuser(b.tuser)["tag"] == tag]

    erased_close = min(cycles_of(12))
    previous_end = max(cycles_of(10))
    checked = 0
    for cycle in range(0, timeline.cycles[-1] + 400, 7):
        request = swap_request(timeline, spans, cycle, random.Random(cycle))
        plain = timeline.swap_after(cycle, random.Random(cycle))
        open_case = erased_close - SWAP_CLEAR_BEFORE <= request <= erased_close + BOUND
        assert request >= cycle and not open_case, (
            f"SWAP write drawn for cycle {cycle} placed in cycle {request}, beside or after "
            f"the close of the erased round 11 in cycle {erased_close} and before its record")
        if plain < previous_end - SWAP_CLEAR_BEFORE:
            assert request == plain, (cycle, request, plain)
            checked += 1
    assert checked > 100 and min(cycles_of(3), default=None) is None


# =============================================================================
# Short cases of the random runs
# =============================================================================

def test_row_read_with_rounds_waiting():
    """A row table read while rounds wait for the next window.

    The default configuration decodes window 0 of 14 rounds, and rounds 12
    and 13 then wait for window 1. A read of the shadow copy never waits for
    a window (section 9.3), and no window is in decode anyway, so the read
    must be answered within a few cycles.
    """
    binary = te.build_top_shared(BUILD)
    img = te.make_image("gross", 12, 6, 0.30)
    beats = te.stream("gross", 14, stim.SEEDS["nominal"], 0.30).beats
    address = image.table_address(0, image.TAB_ROW, 0, copy=0)
    script = te.Script().start(img).until(beats[-1].cycle + 6000)
    script.read(bx.REG_STATUS).table_read(address).wait(64)
    script.finish(drain=True, settle=64)
    read_at = script.go_at + beats[-1].cycle + 6000
    log, _, problems = te.simulate(binary, "random_row_read", script, beats,
                                   max_cycles=read_at + TABLE_READ_WAIT + 2 * BOUND)
    status = [value for cycle, addr, value, _, _ in log.logged if addr == bx.REG_STATUS]
    records = [r for r in te.records_in(log, (0, None)) if r.complete]
    assert status and not status[0] & STATUS_BUSY and len(records) >= 1, (
        f"no window may be in decode at the read: STATUS {status[:1]}, "
        f"{len(records)} records")
    answered = [r for r in log.table_reads if r["addr"] == address]
    assert answered and not problems, (
        f"the read of shadow row word 0 issued near cycle {read_at} was not answered: "
        f"{problems[:2]}")


# =============================================================================
# Output path
# =============================================================================

def test_one_plan_twice_at_once():
    """Two runs of one plan name, the second started late in the first.

    The second run must not write the first one's output while it runs, so
    both logs parse whole and agree.
    """
    binary = te.build_top_shared(BUILD)
    img = te.make_image("gross", 12, 6, 0.30)
    script = te.Script().load(img).reg(bx.REG_CTRL, CTRL_ENABLE).finish(drain=False, settle=64)
    name = "random_twice"
    out = te.RUNS / name / "out.txt"
    out.unlink(missing_ok=True)

    # a table beat line takes at least 28 bytes
    late = 0.75 * 28 * len(img.writes)
    results = {}

    def run(key):
        results[key] = te.simulate(binary, name, script)

    first = threading.Thread(target=run, args=("first",))
    first.start()
    started = time.time()
    while first.is_alive() and not (out.exists() and out.stat().st_size >= late):
        assert time.time() - started < 600, "the first run wrote too little"
        time.sleep(0.02)
    assert first.is_alive(), "the first run ended before the second could start beside it"
    second = threading.Thread(target=run, args=("second",))
    second.start()
    first.join()
    second.join()

    logs = {}
    for key, (log, _, problems) in results.items():
        assert not problems, f"{key} run: {problems}"
        logs[key] = log
    assert len(logs["first"].table_writes) == len(logs["second"].table_writes) > 0
    assert logs["first"].logged == logs["second"].logged
    assert logs["first"].done == logs["second"].done


def test_last_edge_logged():
    """A port event in the cycle of DONE is in the log.

    The first run measures the cycle of the last record beat. The second
    run is the same run with its host script ended so that the testbench
    finishes in exactly that cycle.
    """
    binary = te.build_top_shared(BUILD)
    img = te.make_image("gross", 2, 1, 0.30)
    beats = te.stream("gross", 3, stim.SEEDS["nominal"], 0.30).beats
    tail = beats[-1].cycle + 8000

    def run(name, until):
        log, _, problems = te.simulate(binary, name, te.Script().start(img).until(until), beats)
        assert not problems, f"{name}: {problems}"
        return log

    whole = run("random_last_edge_whole", tail)
    assert whole.outputs, "the first run left no record"
    offset = whole.done["cycle"] - (whole.go + tail)
    last = whole.outputs[-1][0]
    until = last - whole.go - offset
    assert until > beats[-1].cycle + 64, "the last record beat is too close to the stream"
    cut = run("random_last_edge_cut", until)
    assert cut.done["cycle"] == last, (cut.done, last)
    assert cut.outputs == [beat for beat in whole.outputs if beat[0] <= last], (
        f"record beats of cycle {last} missing from the log that ends in that cycle")


@pytest.mark.parametrize("damage", ["nul", "cut", "field", "tag", "after_done", "no_newline"])
def test_parser_stops_at_bad_line(tmp_path, damage):
    """A log line the parser cannot read ends the parse at that line."""
    good = ["RUN 4", "IRQ 4 0", "G 40", "B 50 " + "0" * 32 + " " + "0" * 12 + " 0",
            "O 60 00000000000000ff 1", "RR 70 014 00000001 0", "L 70 014 00000001 0",
            "DONE 90 errors 0 records 1 lost 0"]
    parsed = te.parse_log(write_log(tmp_path / "good.txt", "\n".join(good) + "\n"))
    assert not parsed.unparsed and parsed.done["cycle"] == 90 and len(parsed.outputs) == 1

    bad = list(good)
    text = None
    if damage == "nul":
        bad[4] = "O 60 0000\0\0\0\0\0"
    elif damage == "cut":
        bad[4] = "O 60 00000000"
    elif damage == "field":
        bad[4] = "O 60 00000000000000ff 1 \0"
    elif damage == "tag":
        bad[4] = "\0O 60 00000000000000ff 1"
    elif damage == "after_done":
        bad.append("O 95 00000000000000ff 1")
    else:
        text = "\n".join(good)
    path = write_log(tmp_path / "bad.txt", text if text is not None else "\n".join(bad) + "\n")
    log = te.parse_log(path)
    where = len(bad) if damage == "after_done" else len(good) if damage == "no_newline" else 5
    assert log.unparsed and log.unparsed[0].startswith(f"{where}: "), log.unparsed
    assert log.done is None
    if damage not in ("after_done", "no_newline"):
        assert not log.outputs and not log.reg_reads, "lines after the bad one were read"


def write_log(path, text):
    path.write_bytes(text.encode("latin-1"))
    return path


def test_abandoned_window_with_an_earlier_tag():
    """A window abandoned by ENABLE 0 leaves no record in the model.

    The second stream repeats the tags of the first, so the first tag of
    its final window also opens a record of the first stream. That older
    record must not stand for the abandoned window (section 11.2).
    """
    img = te.make_image("gross", 12, 6, 0.30)
    source = te.stream("gross", 24, stim.SEEDS["nominal"], 0.30)
    log = te.synthetic_log(img, source.beats)
    log.offers = [r.first for r in te.records_in(log, (0, None))]
    log.reg_reads, log.logged = [], []
    kept = len(log.offers)
    tags = list(dict.fromkeys(beat.tuser & 0xFFFF for beat in source.beats))
    again = [beat for beat in source.beats if beat.tuser & 0xFFFF in tags[:3]]

    # flush, a new stream of three rounds, its drain and ENABLE 0 soon after
    cycle = log.done["cycle"] + 10
    log.reg_writes += [(cycle, bx.REG_CTRL, CTRL_ENABLE | CTRL_FLUSH, 0xF, te.OKAY),
                       (cycle + 40, bx.REG_CTRL, CTRL_ENABLE, 0xF, te.OKAY)]
    offset = cycle + 100 - again[0].cycle
    log.beats += [(offset + beat.cycle, beat.tdata, beat.tuser, beat.tlast) for beat in again]
    drain = log.beats[-1][0] + 100
    log.reg_writes += [(drain, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, 0xF, te.OKAY),
                       (drain + 20, bx.REG_CTRL, 0, 0xF, te.OKAY)]
    log.done["cycle"] = drain + 4 * BOUND

    outcome = te.evaluate("random_abandoned", log, replay=observed_replay)
    model = outcome.models[0]
    started = [view for view in model.started if view.stream == 1]
    assert started and started[0].tags[0] == tags[0], [v.tags[:1] for v in model.started]
    assert len(model.records) == kept and not outcome.failures, outcome.report()
