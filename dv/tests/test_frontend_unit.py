# =============================================================================
# test_frontend_unit.py : tol_window and tol_ingest unit tests
# =============================================================================
"""Drive tb_window and tb_ingest from stimulus files and check their logs.

Priors and detectors come from the reference model (tolmodel.bitexact). The
window sequence, readout words and round-tag outcomes come from the small
models below, written from the interface specification, never from the design.
"""

import random
import sys
from collections import namedtuple
from pathlib import Path

import numpy as np
import pytest

import vsim

sys.path.insert(0, str(vsim.ROOT / "dv" / "model"))
from tolmodel import bitexact  # noqa: E402

RTL_WINDOW = [
    vsim.RTL / "tol_pkg.sv",
    vsim.RTL / "tol_ram_1r1w.sv",
    vsim.RTL / "tol_fifo.sv",
    vsim.RTL / "tol_window_store.sv",
    vsim.RTL / "tol_window_load.sv",
    vsim.RTL / "tol_window_fifo.sv",
    vsim.RTL / "tol_window_readout.sv",
    vsim.RTL / "tol_window_queue.sv",
    vsim.RTL / "tol_window_rounds.sv",
    vsim.RTL / "tol_window_start.sv",
    vsim.RTL / "tol_window.sv",
]

ITEM_BEAT, ITEM_OPEN, ITEM_CLOSE, ITEM_ERASED, ITEM_DRAIN = range(5)
OP_ITEM, OP_IDLE, OP_QUIET, OP_RUN, OP_SWAP, OP_END, OP_WAIT = range(7)
EVENT_LOAD, EVENT_START, EVENT_HEADER, EVENT_WORD, EVENT_RELEASE, EVENT_DRAIN = range(6)
RING_ROUNDS = 24
LLR_MAX = 511
MASK32 = 0xFFFFFFFF

# instances: name -> (N_MAX, M_MAX, W_MAX, NLANE)
INSTANCES = {
    "full": (1152, 576, 12, 64),
    "mid": (40, 24, 6, 8),
    "small": (8, 8, 3, 2),
}


def build_window(instance):
    n_max, m_max, w_max, nlane = INSTANCES[instance]
    return vsim.build("tb_window", RTL_WINDOW + [vsim.TB / "tb_window.sv"],
                      f"frontend/window_{instance}",
                      params={"N_MAX": n_max, "M_MAX": m_max, "W_MAX": w_max, "NLANE": nlane})


def run_checked(binary, plusargs, timeout=900):
    code, text = vsim.run(binary, plusargs, timeout=timeout)
    assert code == 0, text[-3000:]
    assert "%Error" not in text and "Assertion failed" not in text, text[-3000:]
    assert "ERROR" not in text, text[-3000:]
    assert "DONE" in text, text[-3000:]
    return text


# =============================================================================
# Window model
# =============================================================================
def answer_bit(window, typ, meas, rnd, lane):
    """Decision bit the testbench engines return (same hash as tb_window)."""
    mix = ((window * 31 + typ * 17 + meas * 13 + rnd * 7 + lane * 3) & MASK32) * 2654435761
    return (mix & MASK32) >> 13 & 1


def osd_value(window, typ):
    """OSD result the testbench engines return with done (same rule as tb_window)."""
    return (window * 7 + typ * 3 + 1) & 31


# fate: None for a window that completes, otherwise the step a flush abandons
# it in ("load", "decode" or "readout")
Window = namedtuple("Window", "base length commit final stream drain_stamp rounds fate",
                    defaults=(None,))


class Round:
    def __init__(self, tag, stamp, erased, samples):
        self.tag = tag
        self.stamp = stamp
        self.erased = erased
        # per type: list of LLRs by sample index, 0 where erased or missing
        self.llr = samples


class WindowStream:
    """Item stream for tb_window with the expected windows, loads and words."""

    def __init__(self, instance, n, m_x, m_z, w, c, bound=4608, zero=256, seed=1):
        self.n_max, self.m_max, self.w_max, self.nlane = INSTANCES[instance]
        self.n, self.m = n, (m_x, m_z)
        self.w, self.c, self.bound, self.zero = w, c, bound, zero
        self.rng = random.Random(seed)
        self.lines = []
        self.rounds = []
        self.windows = []          # Window, or ("drain_done", stream)
        self.base = 0
        self.head = 0
        self.stream = 0
        self.drain_end = None
        self.drain_stamp = None
        self.hold = False
        self.quiet_head = 0
        self.closed = 0
        self.open_round = False

    # stimulus lines
    def _line(self, *fields):
        fields = list(fields) + [0] * (15 - len(fields))
        self.lines.append(" ".join(str(int(f)) for f in fields))

    def beats_per_type(self, typ):
        return (self.n + self.m[typ] + 7) // 8

    def _check_room(self):
        assert len(self.rounds) - self.quiet_head < RING_ROUNDS, "stimulus would overwrite the ring"

    def _close_open(self):
        if self.open_round:
            self.open_round = False
            self.closed += 1

    def round(self, tag, stamp, missing=0.0, drop=(), close="explicit"):
        """A received round; drop lists (typ, beat) pairs never sent.

        Beats carry the round tag and their own stamp. A round that gets all
        its beats closes on the last one. Otherwise it closes on ITEM_CLOSE
        (close="explicit") or on the next round, erased round or drain item.
        """
        self._check_room()
        self._close_open()
        slot = len(self.rounds) % RING_ROUNDS
        samples = []
        order = []
        total = 0
        for typ in range(2):
            count = self.n + self.m[typ]
            values = [0] * (self.beats_per_type(typ) * 8)
            for beat in range(self.beats_per_type(typ)):
                total += 1
                lanes = [self.rng.randint(-LLR_MAX, LLR_MAX) for _ in range(8)]
                if (typ, beat) in drop or self.rng.random() < missing:
                    continue
                order.append((typ, beat, lanes))
                for lane in range(8):
                    if beat * 8 + lane < count:
                        values[beat * 8 + lane] = lanes[lane]
            samples.append(values)
        assert order, "a received round has at least one beat"
        self.rng.shuffle(order)
        for index, (typ, beat, lanes) in enumerate(order):
            self._line(OP_ITEM, ITEM_BEAT, typ, slot, beat, tag, stamp + index, *lanes)
        last_stamp = stamp + len(order) - 1
        self.rounds.append(Round(tag, last_stamp, False, samples))
        if len(order) == total:
            self.closed += 1
        elif close == "explicit":
            self._line(OP_ITEM, ITEM_CLOSE, 0, slot, 0, 0, last_stamp)
            self.closed += 1
        else:
            self.open_round = True
        self._schedule()

    def erased(self, tag, stamp):
        self._check_room()
        self._close_open()
        slot = len(self.rounds) % RING_ROUNDS
        self._line(OP_ITEM, ITEM_ERASED, 0, slot, 0, tag, stamp)
        samples = [[0] * (self.beats_per_type(t) * 8) for t in range(2)]
        self.rounds.append(Round(tag, stamp, True, samples))
        self.closed += 1
        self._schedule()

    def drain(self, stamp):
        """Drain point after every round so far (feed it only when quiet)."""
        self._close_open()
        self._line(OP_ITEM, ITEM_DRAIN, 0, 0, 0, 0, stamp)
        self.drain_end = len(self.rounds)
        self.drain_stamp = stamp
        self._schedule()

    def idle(self, cycles):
        self._line(OP_IDLE, cycles)

    def quiet(self, cycles=40):
        self._line(OP_QUIET, cycles)
        self.quiet_head = self.head

    def busy(self, level):
        """Model engines that stay busy: rounds fed meanwhile start no window."""
        self.hold = level
        if not level:
            self._schedule()

    def swap(self):
        self._line(OP_SWAP)

    def wait(self, event, count):
        """Hold the stimulus until event has been seen count times in this stream."""
        self._line(OP_WAIT, event, count)

    def stream_events(self, skip_last=False):
        """Load beats, starts, headers, words and releases of this stream's windows."""
        counts = [0] * 5
        windows = [w for w in self.windows if w[0] != "drain_done" and w.stream == self.stream]
        for window in windows[:-1] if skip_last else windows:
            counts[EVENT_LOAD] += sum(window.length * (-(-self.n // self.nlane)
                                                       + -(-self.m[typ] // self.nlane))
                                      for typ in range(2))
            counts[EVENT_START] += 1
            counts[EVENT_HEADER] += 1
            counts[EVENT_WORD] += sum(window.commit * -(-self.n // 64) + -(-self.m[typ] // 64)
                                      for typ in range(2))
            counts[EVENT_RELEASE] += 1
        return counts

    def flush(self, fate):
        """i_run low while the last window is in fate; it and the drain are abandoned."""
        last = max(index for index, window in enumerate(self.windows)
                   if window[0] != "drain_done")
        assert self.windows[last].stream == self.stream
        self.windows[last] = self.windows[last]._replace(fate=fate)
        del self.windows[last + 1:]
        self.hold = False
        self.run(0)

    def run(self, level):
        self._line(OP_RUN, level)
        if not level:
            self.rounds = []
            self.base = 0
            self.head = 0
            self.quiet_head = 0
            self.closed = 0
            self.open_round = False
            self.drain_end = None
            self.stream += 1
        else:
            self.idle(20)

    def end(self):
        self._line(OP_END)

    # greedy window model, valid when drains are fed while the unit is quiet
    def _schedule(self):
        while not self.hold:
            if self.drain_end is not None and self.drain_end - self.base <= self.w:
                remaining = self.drain_end - self.base
                if remaining:
                    self._window(remaining, remaining, True)
                self.windows.append(("drain_done", self.stream))
                self.drain_end = None
                continue
            if self.closed - self.base >= self.w:
                self._window(self.w, self.c, False)
                continue
            return
        return

    def _window(self, length, commit, final):
        self.windows.append(Window(self.base, length, commit, final, self.stream,
                                   self.drain_stamp if final else None, list(self.rounds)))
        self.head = self.base + length - 1 if final else self.base
        self.base += commit

    def write(self, path):
        Path(path).write_text("\n".join(self.lines) + "\n")


def expected_loads(stream, rounds, base, length, first, carry, typ):
    """Load beats of one type: {(meas, round, base): (priors, det, lanes)}.

    Priors and detectors are those of the reference model; only the split
    into beats of NLANE lanes is done here.
    """
    n, m, nlane = stream.n, stream.m[typ], stream.nlane
    previous = None if first else rounds[base - 1].llr[typ]
    prior, detectors = bitexact.window_inputs(
        [rounds[base + t].llr[typ] for t in range(length)], previous, n, m,
        np.array(carry, dtype=np.uint8))
    prior = [int(v) for v in prior]
    detectors = [int(v) for v in detectors]
    beats = {}
    for t in range(length):
        for qbase in range(0, n, nlane):
            lanes = [qbase + l < n for l in range(nlane)]
            values = [prior[t * n + qbase + l] if lanes[l] else 0 for l in range(nlane)]
            beats[(0, t, qbase)] = (values, [0] * nlane, lanes)
        for jbase in range(0, m, nlane):
            lanes = [jbase + l < m for l in range(nlane)]
            values = [prior[length * n + t * m + jbase + l] if lanes[l] else 0
                      for l in range(nlane)]
            det = [detectors[t * m + jbase + l] if lanes[l] else 0 for l in range(nlane)]
            beats[(1, t, jbase)] = (values, det, lanes)
    return beats


def unpack_lanes(text, count, width):
    value = int(text, 16)
    mask = (1 << width) - 1
    out = []
    for lane in range(count):
        field = (value >> (lane * width)) & mask
        if width > 1 and field >> (width - 1):
            field -= 1 << width
        out.append(field)
    return out


def parse_log(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        parts = line.split()
        rows.append((parts[0], parts[1:]))
    return rows


def window_groups(rows, nlane):
    """Split the log into one group per window: loads, start, header, words, release.

    Load beats come before the window's start line and the rest after it. A
    flush line ends the window in progress and any load that has not started.
    """
    groups = []
    pending = None
    current = None

    def group():
        return dict(loads={0: {}, 1: {}}, start=None, header=None, words={}, release=None,
                    flushed=False)

    for kind, fields in rows:
        if kind == "L":
            pending = pending or group()
            _, typ, _, meas, rnd, base = (int(x) for x in fields[:6])
            entry = (unpack_lanes(fields[6], nlane, 10), unpack_lanes(fields[7], nlane, 1),
                     [bool(x) for x in unpack_lanes(fields[8], nlane, 1)])
            per = pending["loads"][typ]
            assert (meas, rnd, base) not in per, ("duplicate load beat", len(groups), typ, meas,
                                                  rnd, base)
            per[(meas, rnd, base)] = entry
        elif kind == "S":
            pending = pending or group()
            pending["start"] = fields
            groups.append(pending)
            current, pending = pending, None
        elif kind == "H":
            assert current is not None and current["header"] is None, ("header", fields)
            current["header"] = [int(x) for x in fields]
        elif kind == "W":
            assert current is not None and current["header"] is not None, ("word", fields)
            key = tuple(int(x) for x in fields[:4])
            assert key not in current["words"], ("duplicate word", key)
            current["words"][key] = int(fields[4], 16)
        elif kind == "R":
            assert current is not None and current["header"] is not None, ("release", fields)
            current["release"] = [int(x) for x in fields]
            current = None
        elif kind == "X":
            for open_group in (pending, current):
                if open_group is not None:
                    open_group["flushed"] = True
            if pending is not None:
                groups.append(pending)
            pending = current = None
    assert pending is None, "load beats without a start"
    return groups


def check_flush_rows(stream, rows):
    """While i_run is low nothing is queued or decoded and the ring is empty."""
    flushes = [fields for kind, fields in rows if kind == "X"]
    assert len(flushes) == stream.stream, (len(flushes), stream.stream)
    held = [[int(x) for x in fields] for kind, fields in rows if kind == "Z"]
    assert len(held) >= len(flushes)
    for cycle, limit, deadline, *rest in held:
        # the queue limit of an empty queue is the window's own deadline
        assert limit == deadline, ("queue limit in flush", cycle, limit, deadline)
        assert rest == [0] * 8, ("level, backlog, busy, drain, start, header, word, release",
                                 cycle, rest)


def check_window_log(stream, log_path):
    """Compare the testbench log with the window model; return the load beats checked."""
    rows = parse_log(log_path)
    expected = [w for w in stream.windows if w[0] != "drain_done"]
    drains = [w for w in stream.windows if w[0] == "drain_done"]
    groups = window_groups(rows, stream.nlane)
    assert len(groups) == len(expected), (len(groups), len(expected))
    assert len([r for r in rows if r[0] == "D"]) == len(drains)
    assert rows[-1][0] == "E"
    check_flush_rows(stream, rows)

    carry = [[0] * stream.m[0], [0] * stream.m[1]]
    last_stream = None
    release_cycle = None
    number = 0
    checked_beats = 0
    first = True
    for index, (window, group) in enumerate(zip(expected, groups)):
        base, length, commit, final, stream_id, drain_stamp, rounds, fate = window
        if stream_id != last_stream:
            carry = [[0] * stream.m[0], [0] * stream.m[1]]
            first = True
            number = 0
            release_cycle = None
            last_stream = stream_id
        assert group["flushed"] == (fate is not None), ("flushed", index, fate)

        # loads, all of them unless the flush came during the load
        for typ in range(2):
            want = expected_loads(stream, rounds, base, length, first, carry[typ], typ)
            got = group["loads"][typ]
            if fate == "load":
                assert set(got) <= set(want), ("load beat set", index, typ)
            else:
                assert set(got) == set(want), ("load beat set", index, typ,
                                               sorted(set(want) ^ set(got))[:6])
            for key, value in got.items():
                assert value == want[key], ("load beat", index, typ, key, value, want[key])
                checked_beats += 1
        if fate == "load":
            assert group["start"] is None and any(group["loads"].values()), ("load", index)
            continue

        start = group["start"]
        assert start is not None, ("start", index)
        assert int(start[2]) == length, ("length", index, start)
        assert int(start[5]) == commit, ("committed rounds at the start", index, start)
        if final:
            begin = drain_stamp
            if release_cycle is not None and ((release_cycle - drain_stamp) & MASK32) < (1 << 31) \
                    and release_cycle != drain_stamp:
                begin = release_cycle
        else:
            begin = rounds[base + length - 1].stamp
        assert int(start[3]) == (begin + stream.bound) & MASK32, ("deadline", index, start, begin)
        if fate == "decode":
            assert group["header"] is None and not group["words"] and group["release"] is None, \
                ("abandoned in decode", index, group["header"])
            continue

        header = group["header"]
        erased = sum(rounds[base + t].erased for t in range(length))
        want_header = [number, rounds[base].tag, commit, length, int(final), erased, begin,
                       (number * 5) & 255, (number * 5 + 1) & 255, number & 15,
                       (number + 1) & 15, number & 1, (number + 1) & 1,
                       (number >> 1) & 1, ((number >> 1) + 1) & 1, osd_value(number, 0),
                       osd_value(number, 1)]
        assert header is not None and header[1:] == want_header, ("header", index, header,
                                                                  want_header)

        words = {}
        for typ in range(2):
            count = {0: stream.n, 1: stream.m[typ]}
            spans = [(0, t) for t in range(commit)] + [(1, commit - 1)]
            for meas, rnd in spans:
                for word in range((count[meas] + 63) // 64):
                    bits = 0
                    for bit in range(64):
                        lane = word * 64 + bit
                        if lane < count[meas]:
                            bits |= answer_bit(number, typ, meas, rnd, lane) << bit
                    words[(typ, meas, rnd, word)] = bits
            carry[typ] = [answer_bit(number, typ, 1, commit - 1, j) for j in range(stream.m[typ])]
        got_words = group["words"]
        if fate == "readout":
            assert got_words and set(got_words) < set(words), ("words", index, len(got_words))
            assert all(got_words[key] == words[key] for key in got_words), ("words", index)
            assert group["release"] is None, ("abandoned in readout", index)
            continue
        assert got_words == words, ("words", index, sorted(set(got_words) ^ set(words))[:4],
                                    [(k, hex(words[k]), hex(got_words.get(k, 0)))
                                     for k in words if got_words.get(k) != words[k]][:4])

        # a loaded final window keeps only its last round in the ring
        release = group["release"]
        head = base + length - 1 if final else base
        assert release[1] == head, ("ring head at release", index, release, head)
        release_cycle = release[0]
        first = False
        number += 1
    return checked_beats


def queue_limit_expected(stream, window_index):
    """Queue limit while window window_index decodes, every round closed."""
    base, _, commit = [w for w in stream.windows if w[0] != "drain_done"][window_index][:3]
    rounds = stream.rounds
    limit = None
    q = 1
    next_base = base + commit
    while next_base + stream.w - 1 < len(rounds) and q <= RING_ROUNDS:
        value = (rounds[next_base + stream.w - 1].stamp + stream.bound - q * stream.zero) & MASK32
        if limit is None or ((value - limit) & MASK32) >= (1 << 31):
            limit = value
        next_base += stream.c
        q += 1
    if limit is None:
        # no window queued: the window's own deadline
        last = rounds[base + stream.w - 1]
        return (last.stamp + stream.bound) & MASK32
    return limit


def run_window(tmp_path, instance, stream, **plus):
    binary = build_window(instance)
    stim = tmp_path / "stim.txt"
    log = tmp_path / "log.txt"
    stream.write(stim)
    args = [f"STIM={stim}", f"LOG={log}", f"N={stream.n}", f"MX={stream.m[0]}",
            f"MZ={stream.m[1]}", f"W={stream.w}", f"C={stream.c}", f"BOUND={stream.bound}",
            f"ZERO={stream.zero}"] + [f"{k}={v}" for k, v in plus.items()]
    run_checked(binary, args)
    return check_window_log(stream, log), log


# =============================================================================
# Window scenarios
# =============================================================================
def basic_stream(instance, n, m_x, m_z, w, c, rounds, seed, missing=0.1):
    stream = WindowStream(instance, n, m_x, m_z, w, c, seed=seed)
    stamp = 1000
    tag = 0x1230
    for r in range(rounds):
        if r % 7 == 5:
            stream.erased(tag + r, stamp)
        else:
            stream.round(tag + r, stamp, missing=missing,
                         close="implicit" if r % 3 == 1 else "explicit")
        stamp += 37 + 5 * (r % 3)
        if (len(stream.rounds) - stream.quiet_head) >= RING_ROUNDS - 1:
            stream.quiet()
    stream.quiet()
    return stream


@pytest.mark.parametrize("instance,n,m_x,m_z,w,c", [
    ("full", 150, 70, 66, 4, 2),
    ("full", 97, 64, 33, 5, 3),
    ("mid", 37, 21, 13, 3, 1),
    ("mid", 40, 24, 24, 6, 5),
    ("small", 8, 4, 3, 3, 2),
    ("small", 5, 3, 1, 2, 1),
])
def test_window_loads_and_words(tmp_path, instance, n, m_x, m_z, w, c):
    """Loads, detectors with carry-in, header and readout words over many windows."""
    stream = basic_stream(instance, n, m_x, m_z, w, c, rounds=30, seed=n + w)
    stream.end()
    beats, _ = run_window(tmp_path, instance, stream, LD_READY=70, RD_READY=60, HDR_READY=50,
                          DECODE_MIN=5, DECODE_MAX=40)
    assert beats > 0


def test_window_full_geometry(tmp_path):
    """Full-size code: last ancilla word clamps to the end of the slot."""
    stream = basic_stream("full", 1152, 576, 576, 3, 1, rounds=6, seed=3, missing=0.02)
    stream.end()
    beats, _ = run_window(tmp_path, "full", stream, DECODE_MIN=5, DECODE_MAX=5)
    assert beats == 2 * 4 * 3 * (18 + 9)


def test_window_throughput(tmp_path):
    """With the engines always ready a load moves one beat per cycle."""
    stream = basic_stream("full", 1152, 576, 576, 3, 1, rounds=3, seed=4, missing=0.0)
    stream.end()
    _, log = run_window(tmp_path, "full", stream, DECODE_MIN=5, DECODE_MAX=5)
    for typ in range(2):
        cycles = [int(r[1][0]) for r in parse_log(log) if r[0] == "L" and r[1][1] == str(typ)]
        assert len(cycles) == 3 * 27
        assert cycles[-1] - cycles[0] == len(cycles) - 1, (typ, cycles[0], cycles[-1])


def test_window_drain(tmp_path):
    """Drain: ordinary windows while more than W rounds remain, then one final window."""
    stream = WindowStream("mid", 30, 17, 9, 4, 1, seed=11)
    stamp = 500
    for r in range(9):
        stream.round(100 + r, stamp, missing=0.1)
        stamp += 50
    stream.quiet()
    stream.drain(stamp + 3)
    stream.quiet()
    for r in range(9, 16):
        stream.round(100 + r, stamp, missing=0.1)
        stamp += 50
    stream.quiet()
    stream.drain(stamp + 7)
    stream.quiet()
    stream.drain(stamp + 9)
    stream.quiet()
    # the drain arrives while the engines decode, W rounds are left for the final window
    for r in range(16, 20):
        stream.round(100 + r, stamp, missing=0.1)
        stamp += 50
    stream.busy(True)
    for r in range(20, 24):
        stream.round(100 + r, stamp, missing=0.1)
        stamp += 50
    stream.drain(stamp + 11)
    stream.busy(False)
    stream.quiet()
    for r in range(24, 27):
        stream.round(100 + r, stamp, missing=0.1)
        stamp += 50
    # the drain item follows the close of a window's last round in the next cycle
    stream.busy(True)
    stream.round(127, stamp, missing=0.1)
    stream.drain(stamp + 13)
    stream.busy(False)
    stream.quiet()
    stream.end()
    finals = [w for w in stream.windows if w[0] != "drain_done" and w[3]]
    assert [w[1] for w in finals] == [3, 3, 4, 4]
    assert len([w for w in stream.windows if w[0] == "drain_done"]) == 5
    run_window(tmp_path, "mid", stream, DECODE_MIN=600, DECODE_MAX=600, HDR_READY=30)


def test_window_flush_restarts(tmp_path):
    """i_run low abandons the stream; the next stream starts at round 0 without carry."""
    stream = WindowStream("mid", 24, 16, 16, 3, 2, seed=5)
    stamp = 100
    for r in range(8):
        stream.round(r, stamp)
        stamp += 40
    stream.quiet()
    stream.run(0)
    stream.idle(30)
    stream.run(1)
    for r in range(8):
        stream.round(50 + r, stamp)
        stamp += 40
    stream.quiet()
    stream.end()
    run_window(tmp_path, "mid", stream)


FLUSH_PLUSARGS = {
    "queued": dict(DECODE_MIN=500, DECODE_MAX=500),
    "load": dict(LD_READY=6, DECODE_MIN=50, DECODE_MAX=50),
    "readout": dict(RD_READY=4, DECODE_MIN=50, DECODE_MAX=50),
    "drain": dict(DECODE_MIN=500, DECODE_MAX=500),
}


@pytest.mark.parametrize("point", list(FLUSH_PLUSARGS))
def test_window_flush_points(tmp_path, point):
    """i_run low with windows queued, in a load, a readout or a drain, then a new stream.

    The window in progress leaves no record, queued windows never start, a
    pending drain never completes, and the next stream starts at round 0 with
    window number 0 and no carry-in.
    """
    stream = WindowStream("mid", 24, 16, 12, 3, 2, bound=3000, zero=300, seed=61)
    stamp, tag = 1000, 0x700

    def feed(count):
        nonlocal stamp, tag
        for _ in range(count):
            stream.round(tag, stamp, missing=0.1)
            tag += 1
            stamp += 40

    # window 0 completes, so the abandoned window has a carry-in
    feed(3)
    stream.quiet()
    if point == "drain":
        # window 1 completes, the final window of rounds 4 and 5 is abandoned
        feed(3)
        stream.quiet()
        stream.drain(stamp)
        stream.wait(EVENT_START, stream.stream_events()[EVENT_START])
        stream.idle(30)
        stream.flush("decode")
    else:
        # window 1 starts, windows 2 to 4 queue behind it
        feed(2)
        stream.busy(True)
        feed(6)
        before = stream.stream_events(skip_last=True)
        if point == "queued":
            stream.wait(EVENT_START, before[EVENT_START] + 1)
            stream.idle(30)
            stream.flush("decode")
        elif point == "load":
            stream.wait(EVENT_LOAD, before[EVENT_LOAD] + 4)
            stream.flush("load")
        else:
            stream.wait(EVENT_WORD, before[EVENT_WORD] + 1)
            stream.flush("readout")
    stream.idle(30)
    stream.run(1)

    tag = 0x100
    feed(8)
    stream.quiet()
    if point == "drain":
        feed(2)
        stream.quiet()
        stream.drain(stamp + 5)
        stream.quiet()
    stream.end()
    fates = [w.fate for w in stream.windows if w[0] != "drain_done" and w.fate]
    assert fates == ["load" if point == "load" else "readout" if point == "readout"
                     else "decode"]
    _, log = run_window(tmp_path, "mid", stream, **FLUSH_PLUSARGS[point])

    if point == "queued":
        # the queue limit of the new stream, every round closed by the first done
        rows = parse_log(log)
        last_flush = max(i for i, row in enumerate(rows) if row[0] == "X")
        dones = {}
        for kind, fields in rows[last_flush:]:
            if kind == "Q":
                dones.setdefault(int(fields[1]), fields)
        windows = [w for w in stream.windows if w[0] != "drain_done"]
        fresh = [i for i, w in enumerate(windows) if w.stream == stream.stream]
        assert sorted(dones) == list(range(len(fresh))) and len(fresh) == 3
        for number, index in enumerate(fresh):
            assert int(dones[number][2]) == queue_limit_expected(stream, index), number


def test_window_queue_limit(tmp_path):
    """Queue limit: min over queued windows of deadline minus q zero-cost units."""
    stream = WindowStream("mid", 16, 8, 8, 4, 2, bound=3000, zero=400, seed=6)
    stamps = [100, 200, 300, 400, 500, 600, 700, 2000, 2100, 2200, 2300, 2400]
    for r, stamp in enumerate(stamps):
        stream.round(r, stamp)
    stream.quiet()
    stream.end()
    _, log = run_window(tmp_path, "mid", stream, DECODE_MIN=400, DECODE_MAX=400)
    dones = {}
    for kind, fields in parse_log(log):
        if kind == "Q":
            dones.setdefault(int(fields[1]), fields)
    dones = [dones[k] for k in sorted(dones)]
    windows = [w for w in stream.windows if w[0] != "drain_done"]
    assert len(dones) == len(windows) == 5
    for index, row in enumerate(dones):
        limit, head, level, backlog = (int(x) for x in row[2:6])
        base, length = windows[index][0], windows[index][1]
        assert limit == queue_limit_expected(stream, index), (index, limit)
        assert head == base
        assert level == len(stamps) - base
        assert backlog == max(0, len(stamps) - base - length)


def test_window_swap_between_windows(tmp_path):
    """A swap is granted only between windows and holds off the next one."""
    stream = WindowStream("mid", 20, 10, 10, 3, 1, seed=7)
    stamp = 100
    for r in range(6):
        stream.round(r, stamp)
        stamp += 30
        if r == 3:
            stream.swap()
    stream.quiet()
    stream.end()
    _, log = run_window(tmp_path, "mid", stream, DECODE_MIN=50, DECODE_MAX=80)
    grants = [r for r in parse_log(log) if r[0] == "G"]
    assert len(grants) == 1 and grants[0][1][1] == "0"


# =============================================================================
# Ingest model
# =============================================================================
RTL_INGEST = [
    vsim.RTL / "tol_pkg.sv",
    vsim.RTL / "tol_ram_1r1w.sv",
    vsim.RTL / "tol_ingest_items.sv",
    vsim.RTL / "tol_ingest_ring.sv",
    vsim.RTL / "tol_ingest.sv",
]

FAULT_NAMES = ("CLIPPED", "LEAK", "MISSING", "LATE", "DUP_BEAT", "MALFORMED",
               "CORRUPT_TAG", "RESYNC", "OVERFLOW", "CLAMPED", "CRC", "SWAP_REFUSE",
               "UNCONVERGED", "TABLE_WRITE", "FLUSHED")
OP_CYCLE, OP_IDLE_INGEST, OP_END_INGEST = range(3)
TYPE_MALFORMED = 2


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def wrap13(code):
    low = code & 0x1FFF
    return low - 0x2000 if low & 0x1000 else low


class IngestRound:
    def __init__(self, number, tag, erased, copy, stamp):
        self.number = number
        self.tag = tag
        self.erased = erased
        self.copy = copy
        self.stamp = stamp
        self.beats = {}
        self.accepted = set()
        self.closed = erased
        self.overflow = False


class IngestModel:
    """Round-tag rules of the interface specification, section 4, per port cycle.

    Events of a cycle are taken in the order: drain request and noise swap,
    then the beat, then the idle timeout and the token refill at its end.
    """

    def __init__(self, n, m_x, m_z, gap=8, confirm=3, idle=256, interval=384, burst=8):
        self.n, self.m = n, (m_x, m_z)
        self.gap, self.confirm, self.idle = gap, confirm, idle
        self.interval, self.burst = interval, burst
        self.faults = {name: 0 for name in FAULT_NAMES}
        self.trace = []            # rounds in ring order, drains as ("drain", count, stamp)
        self.noise = 0
        self.noise_waits = 0
        self.noise_done = 0
        self.head = 0
        self.total_entered = 0
        self._stop()

    def _stop(self):
        self.started = False
        self.tag = None
        self.current = None
        self.held = None
        self.candidate = None
        self.tokens = self.burst
        self.phase = 0
        self.idle_count = 0
        self.active = False
        self.created = 0
        self.entered = 0
        self.pending = []
        self.last_entered_tag = None
        self.drain_wait = None
        self.noise_round = None

    def beats_per_type(self, typ):
        return (self.n + self.m[typ] + 7) // 8

    def count(self, name, amount=1):
        self.faults[name] += amount

    # ring
    def _enter(self, rnd):
        rnd.slot = self.entered % RING_ROUNDS
        self.trace.append(rnd)
        self.entered += 1
        self.total_entered += 1
        self.last_entered_tag = rnd.tag

    def _create(self, tag, erased, stamp):
        rnd = IngestRound(self.created, tag, erased, self.noise, stamp)
        self.created += 1
        if self.pending or self.entered - self.head >= RING_ROUNDS:
            rnd.overflow = True
            self.pending.append(rnd)
            self.count("OVERFLOW")
        else:
            self._enter(rnd)
        return rnd

    def enter_pending(self, cycle):
        """Overflowed rounds enter as erased rounds while slots are free."""
        while self.pending and self.entered - self.head < RING_ROUNDS:
            rnd = self.pending.pop(0)
            entry = IngestRound(rnd.number, (self.last_entered_tag + 1) & 0xFFFF, True,
                                rnd.copy, None)
            entry.late_entry = cycle
            self._enter(entry)
            if self.drain_wait is not None:
                self.drain_wait[0] -= 1
                self._drain_emit()

    def _drain_emit(self):
        if self.drain_wait is not None and self.drain_wait[0] == 0:
            self.trace.append(("drain", self.total_entered, self.drain_wait[1]))
            self.drain_wait = None

    def _close(self):
        rnd = self.current
        if rnd is not None and not rnd.closed:
            rnd.closed = True
            if self.noise_round is rnd:
                self.noise_round = None
                self.noise_done += 1

    def _open(self, tag, stamp):
        self.tag = tag
        self.current = self._create(tag, False, stamp)

    def _accept(self, beats, stamp):
        rnd = self.current
        last = False
        for beat in beats:
            key = (beat["type"], beat["index"])
            if key in rnd.accepted:
                self.count("DUP_BEAT")
                continue
            rnd.accepted.add(key)
            last |= beat["last"]
            self.active = True
            if rnd.overflow:
                continue
            total = self.n + self.m[beat["type"]]
            lanes = [i for i in range(8) if beat["index"] + i < total]
            self.count("CLIPPED", sum((beat["clip"] >> i) & 1 for i in lanes))
            self.count("LEAK", sum((beat["leak"] >> i) & 1 for i in lanes))
            rnd.beats[key] = (tuple(wrap13(beat["samples"][i]) for i in lanes),
                              (beat["clip"] | beat["leak"]) & ((1 << len(lanes)) - 1), stamp)
            rnd.stamp = stamp
        total = self.beats_per_type(0) + self.beats_per_type(1)
        if last or len(rnd.accepted) == total:
            self._close()

    def _drop_held(self):
        if self.held is not None:
            self.held = None
            self.count("CORRUPT_TAG")

    def drain(self, cycle):
        if self.drain_wait is not None:
            return
        self._close()
        count = len(self.pending)
        # stamped with the CTRL write, accepted one cycle before the request
        self.drain_wait = [count, cycle - 1]
        self._drain_emit()

    def swap(self):
        self.noise ^= 1
        if self.current is not None and not self.current.closed:
            self.noise_round = self.current
        else:
            self.noise_done += 1

    def beat(self, beat, cycle):
        typ, index = beat["type"], beat["index"]
        if typ >= TYPE_MALFORMED or index % 8 or index >= self.n + self.m[typ]:
            self.count("MALFORMED")
            return
        tag = beat["tag"]
        cand = self.candidate
        # rules 2 and 3: no round yet, or the candidate's tag or the one after it
        # unless that is the current tag
        paired = cand and tag in (cand[0], (cand[0] + 1) & 0xFFFF) and tag != self.tag
        if self.started and not paired:
            d = signed16(tag - self.tag)
            if d == 0:
                self._drop_held()
                if self.current.closed:
                    self.count("LATE")
                elif (typ, index) in self.current.accepted:
                    self.count("DUP_BEAT")
                else:
                    self._accept([beat], cycle)
                return
            if -self.gap <= d < 0:
                self.count("LATE")
                self._drop_held()
                return
        self._pair(beat, cycle)

    def _pair(self, beat, cycle):
        """Rule 6: hold the beat, or confirm the held beat's tag (rules 7 and 8)."""
        tag = beat["tag"]
        if self.held is None or self.held["tag"] != tag:
            self._drop_held()
            self.held = beat
            self.active = True
            return
        held, self.held = self.held, None
        resync = False
        if not self.started:
            need, erased = 1, 0
        else:
            d = signed16(tag - self.tag)
            if 1 <= d <= self.gap:
                need, erased = d, d - 1
            else:
                # A beat sent here by rule 3 can be confirmed at -GAP <= d <= 0,
                # which rule 8 does not name; it is taken as a candidate as well.
                cand = self.candidate
                if cand is None or cand[0] not in (tag, (tag - 1) & 0xFFFF):
                    cand = (tag, 1)
                elif cand[0] != tag:
                    cand = (tag, min(cand[1] + 1, 15))
                self.candidate = cand
                confirm = max(self.confirm, 1)      # CONFIRM 0 acts as 1
                if cand[1] < confirm:
                    self.count("CORRUPT_TAG", 2)
                    return
                # every candidate round before this one is filled, also after
                # attempts that the bucket refused
                need, erased, resync = confirm, cand[1] - 1, True
        if self.tokens < need:
            self.count("CORRUPT_TAG", 2)
            return
        self.tokens -= need
        self.started = True
        self.candidate = None
        self._close()
        for skip in range(erased, 0, -1):
            self._create((tag - skip) & 0xFFFF, True, cycle)
            self.count("MISSING")
        self._open(tag, cycle)
        if (held["type"], held["index"]) < (beat["type"], beat["index"]):
            self._accept([held, beat], cycle)
        else:
            self.count("CORRUPT_TAG")
            self._accept([beat], cycle)
        if resync:
            self.count("RESYNC")

    def end_cycle(self):
        rnd = self.current
        waiting = (rnd is not None and not rnd.closed) or self.held is not None
        if self.active or not waiting:
            self.idle_count = 0
        else:
            self.idle_count += 1
            if self.idle and self.idle_count >= self.idle:
                self._drop_held()
                self._close()
                self.idle_count = 0
        self.active = False
        self.phase += 1
        if self.interval and self.phase >= self.interval:
            self.phase = 0
            self.tokens = min(self.burst, self.tokens + 1)

    def cycle(self, entry, cycle):
        """One port cycle: entry holds beat, run, drain, swap and head."""
        self.head = entry["head"]
        if entry["swap"]:
            self.swap()
        if not entry["run"]:
            if entry["beat"] is not None:
                self.count("FLUSHED")
            if self.current is not None and not self.current.closed:
                self.current.abandoned = True
            if self.current is not None and not self.current.closed and self.noise_round:
                self.noise_round = None
                self.noise_done += 1
            self._stop()
            self.trace.append(("flush",))
            return
        self.enter_pending(cycle)
        if entry["drain"]:
            self.drain(cycle)
        if entry["beat"] is not None:
            self.beat(entry["beat"], cycle)
        self.end_cycle()


class IngestStream:
    """Per-cycle stimulus for tb_ingest with its model run alongside."""

    def __init__(self, n, m_x, m_z, seed=1, **cfg):
        self.cfg = dict(cfg)
        self.model = IngestModel(n, m_x, m_z, **cfg)
        self.rng = random.Random(seed)
        self.lines = []
        self.cycle = 1          # the testbench drives the first line in cycle 1
        self.run_level = 1
        self.head = 0

    def step(self, beat=None, drain=0, swap=0):
        fields = [OP_CYCLE, 0, 0, 0, 0, 0, 0, 0] + [0] * 8
        if beat is not None:
            fields[1:8] = [1, beat["tag"], beat["type"], beat["index"], beat["clip"],
                           beat["leak"], int(beat["last"])]
            fields[8:16] = beat["samples"]
        fields += [self.run_level, drain, swap, self.head]
        self.lines.append(" ".join(str(int(f)) for f in fields))
        self.model.cycle(dict(beat=beat, run=self.run_level, drain=drain, swap=swap,
                              head=self.head), self.cycle)
        self.cycle += 1

    def idle(self, count):
        for _ in range(count):
            self.step()

    def set_run(self, level):
        self.run_level = level

    def set_head(self, head):
        self.head = head

    def make_beat(self, tag, typ, index, last=False, clip=0, leak=0):
        return dict(tag=tag & 0xFFFF, type=typ, index=index, clip=clip, leak=leak, last=last,
                    samples=[self.rng.randint(0, 0xFFFF) for _ in range(8)])

    def round_beats(self, tag, order="natural", drop=(), last=True, clip_rate=0.0):
        beats = []
        for typ in range(2):
            for b in range(self.model.beats_per_type(typ)):
                if (typ, b) in drop:
                    continue
                clip = sum(1 << i for i in range(8) if self.rng.random() < clip_rate)
                leak = sum(1 << i for i in range(8) if self.rng.random() < clip_rate)
                beats.append(self.make_beat(tag, typ, 8 * b, clip=clip, leak=leak))
        if order == "shuffle":
            self.rng.shuffle(beats)
        if last and beats:
            beats[-1]["last"] = True
        return beats

    def send(self, beats, gap=0):
        for beat in beats:
            self.step(beat)
            self.idle(gap)

    def write(self, path):
        Path(path).write_text("\n".join(self.lines + [f"{OP_END_INGEST}" + " 0" * 19]) + "\n")

    def plusargs(self):
        names = {"gap": "GAP", "confirm": "CONFIRM", "idle": "IDLE", "interval": "INTERVAL",
                 "burst": "BURST"}
        args = [f"N={self.model.n}", f"MX={self.model.m[0]}", f"MZ={self.model.m[1]}"]
        args += [f"{names[k]}={v}" for k, v in self.cfg.items()]
        return args


def build_ingest(n_max=1152, m_max=576):
    return vsim.build("tb_ingest", RTL_INGEST + [vsim.TB / "tb_ingest.sv"],
                      f"frontend/ingest_{n_max}_{m_max}",
                      params={"N_MAX": n_max, "M_MAX": m_max})


def parse_ingest_log(path, model):
    """Rebuild the ring trace from the item log with the window's rules.

    A beat that opens a round in a later slot than the next one implies erased
    rounds for the slots between, with the tags before its own and its stamp.
    """
    items, faults, rounds_inc, swaps_done, end = [], {name: 0 for name in FAULT_NAMES}, 0, 0, None
    for line in Path(path).read_text().splitlines():
        parts = line.split()
        if parts[0] == "I":
            items.append([int(x) for x in parts[1:]])
        elif parts[0] == "X":
            items.append(None)
        elif parts[0] == "F":
            faults[FAULT_NAMES[int(parts[2])]] += int(parts[3])
        elif parts[0] == "R":
            rounds_inc += 1
        elif parts[0] == "N":
            swaps_done += 1
        elif parts[0] == "E":
            end = [int(x) for x in parts[1:]]
    total = model.beats_per_type(0) + model.beats_per_type(1)
    trace = []
    current = None
    next_slot = 0
    for fields in items:
        if fields is None:
            # flush: the next stream starts at slot 0
            current = None
            next_slot = 0
            continue
        _, kind, slot, typ, beat, copy, tag, stamp, erase = fields[:9]
        x = [value - (1 << 13) if value >> 12 else value for value in fields[9:]]
        if kind == ITEM_BEAT and (current is None or current["closed"] or current["tag"] != tag):
            if current is not None:
                current["closed"] = True
            skipped = (slot - next_slot) % RING_ROUNDS
            for index in range(skipped):
                trace.append(dict(kind="erased", slot=(next_slot + index) % RING_ROUNDS,
                                  tag=(tag - skipped + index) & 0xFFFF, stamp=stamp, closed=True))
            next_slot = (slot + 1) % RING_ROUNDS
            current = dict(kind="round", slot=slot, tag=tag, copy=copy, beats={}, closed=False,
                           erased=False, stamp=None)
            trace.append(current)
        if kind == ITEM_BEAT:
            assert slot == current["slot"] and copy == current["copy"], fields
            key = (typ, beat * 8)
            assert key not in current["beats"], ("beat twice", fields)
            lanes = min(8, model.n + model.m[typ] - beat * 8)
            current["beats"][key] = (tuple(x[:lanes]), erase & ((1 << lanes) - 1), stamp)
            current["stamp"] = stamp
            if len(current["beats"]) == total:
                current["closed"] = True
        elif kind == ITEM_CLOSE:
            assert current is not None and not current["closed"], ("close", fields)
            assert stamp == current["stamp"], ("close stamp", fields, current["stamp"])
            current["closed"] = True
        elif kind == ITEM_ERASED:
            assert slot == next_slot, ("erased round slot", fields, next_slot)
            next_slot = (slot + 1) % RING_ROUNDS
            if current is not None:
                current["closed"] = True
            current = None
            trace.append(dict(kind="erased", slot=slot, tag=tag, stamp=stamp, closed=True))
        elif kind == ITEM_DRAIN:
            if current is not None:
                current["closed"] = True
            current = None
            trace.append(dict(kind="drain", stamp=stamp))
        else:
            raise AssertionError(("unexpected item", fields))
    return trace, faults, rounds_inc, swaps_done, end


def check_ingest(stream, log_path):
    model = stream.model
    trace, faults, rounds_inc, swaps_done, end = parse_ingest_log(log_path, model)
    assert end is not None and end[1] == 0, ("tready low out of reset", end)
    want = [e for e in model.trace if not (isinstance(e, tuple) and e[0] == "flush")]
    got_rounds = [e for e in trace if e["kind"] != "drain"]
    want_rounds = [e for e in want if not isinstance(e, tuple)]
    assert len(got_rounds) == len(want_rounds), (len(got_rounds), len(want_rounds))
    entered = 0
    for index, (got, rnd) in enumerate(zip(got_rounds, want_rounds)):
        assert got["slot"] == rnd.slot, ("slot", index, got, rnd.slot)
        assert got["tag"] == rnd.tag, ("tag", index, got["tag"], rnd.tag)
        if rnd.erased:
            assert got["kind"] == "erased", ("erased round", index, got)
            if getattr(rnd, "late_entry", None) is None:
                assert got["stamp"] == rnd.stamp, ("erased stamp", index, got, rnd.stamp)
        else:
            assert got["kind"] == "round", ("received round", index, got)
            assert got["copy"] == rnd.copy, ("noise copy", index)
            assert got["beats"] == rnd.beats, ("beats", index, rnd.tag, [
                (key, got["beats"].get(key), rnd.beats.get(key))
                for key in sorted(set(got["beats"]) | set(rnd.beats))
                if got["beats"].get(key) != rnd.beats.get(key)])
            if not getattr(rnd, "abandoned", False):
                assert got["closed"] == rnd.closed, ("closed", index, got["closed"], rnd.closed)
        entered += 1
    got_drains = [(sum(1 for e in trace[:i] if e["kind"] != "drain"), e["stamp"])
                  for i, e in enumerate(trace) if e["kind"] == "drain"]
    want_drains = [(e[1], e[2]) for e in want if isinstance(e, tuple) and e[0] == "drain"]
    assert got_drains == want_drains, (got_drains, want_drains)
    for name in FAULT_NAMES:
        assert faults[name] == model.faults[name], (name, faults[name], model.faults[name])
    assert rounds_inc == entered
    assert swaps_done == model.noise_done, (swaps_done, model.noise_done)
    return len(got_rounds)


def run_ingest(tmp_path, stream, n_max=1152, m_max=576):
    binary = build_ingest(n_max, m_max)
    stim = tmp_path / "stim.txt"
    log = tmp_path / "log.txt"
    stream.write(stim)
    run_checked(binary, [f"STIM={stim}", f"LOG={log}"] + stream.plusargs())
    return check_ingest(stream, log)


# =============================================================================
# Ingest scenarios
# =============================================================================
def test_ingest_clean_rounds(tmp_path):
    """Complete rounds in order and shuffled: one BEAT item per beat, closed on the last."""
    stream = IngestStream(37, 21, 13, seed=21)
    for r in range(6):
        stream.send(stream.round_beats(0x100 + r, order="shuffle" if r % 2 else "natural",
                                       last=bool(r % 3)))
        stream.idle(r % 3)
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 6
    assert sum(stream.model.faults.values()) == 0


def test_ingest_tag_rules(tmp_path):
    """Late, duplicate, malformed, corrupted and held beats, skipped tags and a resync."""
    stream = IngestStream(30, 17, 9, seed=22, gap=4, confirm=2, interval=10, burst=15)
    beat = stream.make_beat
    stream.send(stream.round_beats(10, drop={(1, 1)}, last=False))
    stream.step(beat(10, 0, 8))                 # duplicate
    stream.step(beat(10, 2, 0))                 # bad type
    stream.step(beat(10, 0, 4))                 # misaligned
    stream.step(beat(10, 1, 30 + 9 + 8))        # beyond N + M
    stream.step(beat(9, 0, 0))                  # late
    stream.step(beat(0x7777, 0, 0))             # corrupted, held then dropped
    stream.step(beat(10, 1, 8))                 # the missing beat completes the round
    stream.step(beat(10, 0, 0))                 # closed round: late
    stream.send(stream.round_beats(11))
    stream.send(stream.round_beats(14))         # two skipped tags
    stream.send(stream.round_beats(15, drop={(0, 0)}, last=True))
    stream.step(beat(15, 0, 0))                 # after tlast: late
    stream.step(beat(11, 0, 8))                 # d = -GAP: late
    stream.step(beat(10, 0, 8))                 # d = -GAP - 1: held
    stream.step(beat(15, 1, 8))                 # drops the held beat
    stream.send(stream.round_beats(19))         # d = GAP: three erased rounds
    stream.idle(2)
    stream.send(stream.round_beats(24))         # d = GAP + 1: candidate only
    stream.send(stream.round_beats(25))         # candidate confirmed: resync, one erased round
    for r in range(3):                          # counter restart: resync on the second round
        stream.send(stream.round_beats(0x4000 + r))
        stream.idle(2)
    stream.idle(30)
    run_ingest(tmp_path, stream)
    faults = stream.model.faults
    assert faults["MISSING"] == 2 + 3 + 1 + 1
    assert faults["RESYNC"] == 2 and faults["MALFORMED"] == 3
    assert faults["DUP_BEAT"] == 1 and faults["LATE"] >= 4 and faults["CORRUPT_TAG"] >= 4


def test_ingest_rate_and_idle(tmp_path):
    """The token bucket limits new rounds; the idle timeout closes a round and drops a held beat."""
    stream = IngestStream(16, 8, 8, seed=23, interval=40, burst=2, idle=12)
    for r in range(6):
        stream.send(stream.round_beats(r, last=False))
    stream.idle(120)
    stream.send(stream.round_beats(6, drop={(1, 0)}, last=False))
    stream.step(stream.make_beat(0x2222, 0, 0))
    stream.idle(30)
    stream.send(stream.round_beats(7, last=False))
    stream.idle(30)
    run_ingest(tmp_path, stream)
    assert stream.model.faults["CORRUPT_TAG"] >= 4


def test_ingest_overflow_and_drain(tmp_path):
    """Rounds beyond the ring overflow and enter later as erased rounds; the drain waits for them."""
    stream = IngestStream(8, 8, 8, seed=24, burst=15, interval=4)
    for r in range(27):
        stream.send(stream.round_beats(r))
        stream.idle(3)
    stream.step(drain=1)
    stream.idle(10)
    stream.set_head(10)
    stream.idle(40)
    stream.send(stream.round_beats(27))
    stream.idle(10)
    stream.step(drain=1)
    stream.idle(20)
    run_ingest(tmp_path, stream)
    assert stream.model.faults["OVERFLOW"] == 3


def test_ingest_drain_and_noise_swap(tmp_path):
    """A drain closes the open round; a noise swap moves later rounds to the other copy."""
    stream = IngestStream(20, 12, 12, seed=25)
    beats = stream.round_beats(1, last=False)
    stream.send(beats[:3])
    stream.step(swap=1)
    stream.send(beats[3:5])
    stream.step(drain=1)
    stream.idle(5)
    stream.send(stream.round_beats(2, last=False)[:4])
    stream.idle(300)
    stream.step(swap=1)
    stream.send(stream.round_beats(3))
    stream.idle(20)
    run_ingest(tmp_path, stream)
    assert stream.model.noise_done == 2


def test_ingest_flush(tmp_path):
    """i_run low drops beats as FLUSHED; the next stream starts at slot 0."""
    stream = IngestStream(20, 12, 12, seed=26)
    for r in range(3):
        stream.send(stream.round_beats(r))
    stream.send(stream.round_beats(3)[:2])
    stream.idle(20)
    stream.set_run(0)
    stream.send(stream.round_beats(4)[:3])
    stream.set_run(1)
    stream.idle(2)
    for r in range(2):
        stream.send(stream.round_beats(0x9000 + r))
    stream.idle(20)
    run_ingest(tmp_path, stream)
    assert stream.model.faults["FLUSHED"] == 3


def test_ingest_clip_leak(tmp_path):
    """Clip and leak flags erase samples and are counted on valid lanes only."""
    stream = IngestStream(13, 6, 5, seed=27)
    for r in range(4):
        stream.send(stream.round_beats(r, clip_rate=0.3))
    stream.idle(20)
    run_ingest(tmp_path, stream)
    assert stream.model.faults["CLIPPED"] > 0 and stream.model.faults["LEAK"] > 0


def test_ingest_full_rate(tmp_path):
    """Full-size rounds back to back at one beat per cycle for many rounds."""
    stream = IngestStream(1152, 576, 576, seed=28, interval=300, burst=15)
    for r in range(40):
        stream.send(stream.round_beats(r, order="shuffle" if r % 2 else "natural"))
        stream.set_head(max(0, r - 12))
    stream.idle(50)
    assert run_ingest(tmp_path, stream) == 40


def model_rounds(stream):
    """Rounds of the model trace as (tag, erased, accepted positions)."""
    return [(rnd.tag, rnd.erased, sorted(rnd.beats)) for rnd in stream.model.trace
            if not isinstance(rnd, tuple)]


def all_positions(stream):
    model = stream.model
    return sorted((typ, 8 * b) for typ in range(2) for b in range(model.beats_per_type(typ)))


def test_ingest_first_round_needs_confirm(tmp_path):
    """A stray beat of the round before the stream cannot open the first round."""
    stream = IngestStream(16, 8, 8, seed=41)
    full = all_positions(stream)
    stream.step(stream.make_beat(0x2FFF, 1, 16, last=True))
    stream.send(stream.round_beats(0x3000))
    stream.send(stream.round_beats(0x3001))
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 2
    assert model_rounds(stream) == [(0x3000, False, full), (0x3001, False, full)]
    faults = stream.model.faults
    assert faults["CORRUPT_TAG"] == 1 and faults["MISSING"] == 0 and faults["LATE"] == 0


def test_ingest_held_beat_position(tmp_path):
    """A held beat enters the confirmed round only from below the confirming beat."""
    stream = IngestStream(16, 8, 8, seed=42)
    full = all_positions(stream)
    stream.send(stream.round_beats(0x50))
    # last beat of 0x51 with the next tag
    corrupted = stream.round_beats(0x51)
    corrupted[-1]["tag"] = 0x52
    stream.send(corrupted)
    genuine = stream.round_beats(0x52)
    stream.send(genuine)
    # first beat of 0x53 twice, so the held beat is not below
    repeated = stream.round_beats(0x53)
    stream.send(repeated[:1] + repeated)
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 4
    rounds = model_rounds(stream)
    assert rounds == [(0x50, False, full), (0x51, False, full[:-1]), (0x52, False, full),
                      (0x53, False, full)]
    last = stream.model.trace[2].beats[full[-1]][0]
    lanes = len(last)
    assert last == tuple(wrap13(x) for x in genuine[-1]["samples"][:lanes])
    faults = stream.model.faults
    assert faults["CORRUPT_TAG"] == 2 and faults["DUP_BEAT"] == 0 and faults["LATE"] == 0


def test_ingest_restart_keeps_time_base(tmp_path):
    """A tag restart is followed after CONFIRM rounds, with CONFIRM-1 erased rounds before it."""
    stream = IngestStream(16, 8, 8, seed=43, gap=8, confirm=3, interval=10, burst=8)
    full = all_positions(stream)
    for tag in (20000, 20001, 20002, 20003, 0, 1, 2, 3):
        stream.send(stream.round_beats(tag))
        stream.idle(2)
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 8
    assert model_rounds(stream) == [(20000, False, full), (20001, False, full),
                                    (20002, False, full), (20003, False, full),
                                    (0, True, []), (1, True, []), (2, False, full),
                                    (3, False, full)]
    faults = stream.model.faults
    assert faults["MISSING"] == 2 and faults["RESYNC"] == 1 and faults["CORRUPT_TAG"] == 12


def test_ingest_candidate_before_late(tmp_path):
    """A restart to a tag just behind the late window resyncs on the third round, not late."""
    stream = IngestStream(16, 8, 8, seed=44, gap=8, confirm=3, interval=10, burst=8)
    full = all_positions(stream)
    for tag in (4998, 4999, 5000, 4990, 4991, 4992, 4993):
        stream.send(stream.round_beats(tag))
        stream.idle(2)
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 7
    assert model_rounds(stream)[3:] == [(4990, True, []), (4991, True, []), (4992, False, full),
                                        (4993, False, full)]
    faults = stream.model.faults
    assert faults["LATE"] == 0 and faults["RESYNC"] == 1 and faults["MISSING"] == 2


def test_ingest_resync_rate_limited(tmp_path):
    """A resync without CONFIRM tokens completes one round later and fills every candidate round."""
    stream = IngestStream(16, 8, 8, seed=45, gap=4, confirm=3, interval=40, burst=3)
    full = all_positions(stream)
    for tag in (0, 1, 2, 0x900, 0x901, 0x902):
        stream.send(stream.round_beats(tag))
    assert stream.model.candidate == (0x902, 3) and stream.model.tokens < 3
    stream.idle(150)
    stream.send(stream.round_beats(0x903))
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 7
    assert model_rounds(stream)[3:] == [(0x900, True, []), (0x901, True, []),
                                        (0x902, True, []), (0x903, False, full)]
    faults = stream.model.faults
    assert faults["RESYNC"] == 1 and faults["MISSING"] == 3


def test_ingest_resync_after_refused_attempts(tmp_path):
    """Two refused resyncs, then one taken: every candidate round is filled, so numbering holds."""
    stream = IngestStream(16, 8, 8, seed=47, gap=4, confirm=2, interval=100, burst=3)
    full = all_positions(stream)
    for tag in (0, 1, 2, 0x500, 0x501, 0x502):
        stream.send(stream.round_beats(tag))
    assert stream.model.candidate == (0x502, 3) and stream.model.tokens < 2
    stream.idle(250)
    for tag in (0x503, 0x504):
        stream.send(stream.round_beats(tag))
        stream.idle(120)
    assert run_ingest(tmp_path, stream) == 8
    assert model_rounds(stream) == [(0, False, full), (1, False, full), (2, False, full),
                                    (0x500, True, []), (0x501, True, []), (0x502, True, []),
                                    (0x503, False, full), (0x504, False, full)]
    faults = stream.model.faults
    assert faults["RESYNC"] == 1 and faults["MISSING"] == 3


def test_ingest_candidate_into_open_round(tmp_path):
    """A candidate chain that reaches the open round's tag never opens a second round."""
    stream = IngestStream(6, 4, 4, seed=48, gap=1, confirm=1, interval=7, burst=1)
    beat = stream.make_beat
    stream.step(beat(0x7C00, 0, 0))
    stream.step(beat(0x7C00, 0, 8))
    stream.step(beat(0x7BFE, 1, 0))             # candidate, refused for tokens
    stream.step(beat(0x7BFE, 1, 0))
    stream.step(beat(0x7BFF, 0, 0))             # candidate successor, refused
    stream.step(beat(0x7BFF, 0, 8))
    stream.step(beat(0x7C00, 1, 0))             # current tag: into the open round
    stream.step(beat(0x7C00, 1, 0))
    stream.idle(40)
    stream.send(stream.round_beats(0x7C01))
    stream.idle(20)
    run_ingest(tmp_path, stream)
    tags = [tag for tag, _, _ in model_rounds(stream)]
    assert tags == [0x7C00, 0x7C01]
    assert model_rounds(stream)[0][2] == [(0, 0), (0, 8), (1, 0)]
    faults = stream.model.faults
    assert faults["RESYNC"] == 0 and faults["DUP_BEAT"] == 1


def test_ingest_idle_and_drain_keep_held(tmp_path):
    """The idle timer restarts on held beats and drops a lone held beat; a drain keeps it."""
    stream = IngestStream(16, 8, 8, seed=46, idle=12, gap=4, confirm=3, interval=10)
    full = all_positions(stream)
    # a lone held beat times out before the first round
    stream.step(stream.make_beat(7, 0, 0))
    stream.idle(30)
    stream.send(stream.round_beats(7, drop={(0, 0)}))
    # a newly held beat restarts the timer of the open round
    beats = stream.round_beats(8)
    stream.send(beats[:3])
    stream.idle(8)
    stream.step(stream.make_beat(0x6666, 0, 0))
    stream.idle(8)
    stream.send(beats[3:])
    # a drain closes the open round and keeps the held beat
    beats = stream.round_beats(9)
    stream.send(beats[:4])
    stream.send(stream.round_beats(10)[:1])
    stream.idle(2)
    stream.step(drain=1)
    stream.idle(2)
    stream.send(stream.round_beats(10, drop={(0, 0)}))
    # and keeps the resynchronization candidate
    for tag in (0x800, 0x801):
        stream.send(stream.round_beats(tag))
        stream.step(drain=1)
        stream.idle(3)
    stream.send(stream.round_beats(0x802))
    stream.idle(20)
    run_ingest(tmp_path, stream)
    rounds = model_rounds(stream)
    assert rounds == [(7, False, full[1:]), (8, False, full), (9, False, full[:4]),
                      (10, False, full), (0x800, True, []), (0x801, True, []),
                      (0x802, False, full)]
    drains = [e for e in stream.model.trace if isinstance(e, tuple) and e[0] == "drain"]
    assert [e[1] for e in drains] == [3, 4, 4]
    faults = stream.model.faults
    assert faults["CORRUPT_TAG"] == 2 + 6 * 2 and faults["LATE"] == 0
    assert faults["RESYNC"] == 1


@pytest.mark.parametrize("seed,freeze", [(31, False), (32, False), (33, False), (34, True),
                                         (35, True)])
def test_ingest_random(tmp_path, seed, freeze):
    """Random faults against the model: tags, beats, drains, swaps and flushes.

    With freeze the ring head stops for a while, so rounds overflow and enter
    later. The stream then pauses, because overflowed rounds enter only in
    cycles with an empty item queue.
    """
    rng = random.Random(seed)
    stream = IngestStream(rng.choice([8, 21, 40]), rng.choice([3, 8, 16]), rng.choice([5, 8]),
                          seed=seed, gap=rng.randint(1, 6), confirm=rng.randint(1, 4),
                          idle=rng.choice([0, 9, 40]), interval=rng.choice([0, 5, 30]),
                          burst=rng.randint(1, 15))
    tag = rng.randint(0, 0xFFFF)
    head_lag = 6
    for step in range(400):
        choice = rng.random()
        beats = stream.round_beats(tag, order="shuffle", drop={(rng.randint(0, 1), 0)}
                                   if rng.random() < 0.2 else (), last=rng.random() < 0.5)
        for beat in beats:
            event = rng.random()
            if event < 0.03:
                beat = dict(beat, tag=rng.randint(0, 0xFFFF))
            elif event < 0.05:
                beat = dict(beat, type=rng.choice([2, 3]))
            stream.step(beat)
            if rng.random() < 0.05:
                stream.step(beat)
            if rng.random() < 0.1:
                stream.idle(rng.randint(1, 12))
        if choice < 0.1:
            tag += rng.randint(2, 8)
        elif choice < 0.13:
            tag = rng.randint(0, 0xFFFF)
        else:
            tag += 1
        if rng.random() < 0.05:
            stream.step(drain=1)
        if rng.random() < 0.05:
            stream.step(swap=1)
        if rng.random() < 0.02:
            # items still queued when i_run falls are abandoned with the ring
            stream.idle(20)
            stream.set_run(0)
            stream.set_head(0)
            stream.idle(rng.randint(1, 4))
            stream.set_run(1)
        frozen = freeze and step % 80 >= 40
        if not frozen:
            stream.set_head(max(0, stream.model.entered - head_lag) if stream.run_level else 0)
            while stream.model.pending and stream.run_level:
                # overflowed rounds enter one every other cycle in the design, at
                # once in the model, so the stream waits until they are all in
                stream.idle(2 * len(stream.model.pending) + 10)
                stream.set_head(max(0, stream.model.entered - head_lag))
        stream.idle(3)
    stream.idle(60)
    run_ingest(tmp_path, stream, n_max=40, m_max=16)


@pytest.mark.parametrize("seed", [51, 52, 53, 54])
def test_ingest_random_restarts(tmp_path, seed):
    """Random tag restarts ahead and behind, skips, corrupted last beats and drains.

    The bucket is often short of CONFIRM tokens, so resyncs are rate-limited
    and candidates walk on with the stream.
    """
    rng = random.Random(seed)
    gap, confirm = rng.randint(1, 8), rng.randint(1, 5)
    stream = IngestStream(rng.choice([8, 21]), rng.choice([3, 8]), rng.choice([5, 8]), seed=seed,
                          gap=gap, confirm=confirm, idle=rng.choice([0, 7, 30]),
                          interval=rng.choice([3, 12, 40]), burst=rng.randint(confirm, 15))
    tag = rng.randint(0, 0xFFFF)
    if rng.random() < 0.5:
        stream.step(stream.make_beat(tag - 1, 1, 8, last=True))
    for _ in range(150):
        beats = stream.round_beats(tag, order="natural" if rng.random() < 0.7 else "shuffle",
                                   last=rng.random() < 0.5)
        if rng.random() < 0.15:
            beats[-1] = dict(beats[-1], tag=(tag + 1) & 0xFFFF)
        for beat in beats:
            stream.step(beat)
            if rng.random() < 0.05:
                stream.idle(rng.randint(1, 40))
        choice = rng.random()
        if choice < 0.08:
            tag -= gap + rng.randint(1, 3)
        elif choice < 0.12:
            tag += gap + rng.randint(1, 20)
        elif choice < 0.18:
            tag += rng.randint(2, gap + 1)
        else:
            tag += 1
        if rng.random() < 0.05:
            stream.step(drain=1)
        stream.set_head(max(0, stream.model.entered - 6))
        while stream.model.pending:
            stream.idle(2 * len(stream.model.pending) + 10)
            stream.set_head(max(0, stream.model.entered - 6))
        stream.idle(rng.choice([0, 1, 3]))
    stream.idle(60)
    run_ingest(tmp_path, stream, n_max=40, m_max=16)
    assert stream.model.faults["RESYNC"] > 0 and stream.model.faults["MISSING"] > 0


def test_ingest_full_rate_skips(tmp_path):
    """Full-size rounds at one beat per cycle, each skipping 14 tags.

    The ring head lags 20 rounds, so later skips overflow the ring and their
    rounds enter as erased rounds when slots free.
    """
    stream = IngestStream(1152, 576, 576, seed=29, gap=15, interval=20, burst=15)
    tag = 0
    for r in range(4):
        stream.send(stream.round_beats(tag))
        stream.set_head(max(0, stream.model.entered - 20))
        tag += 15
    stream.idle(60)
    run_ingest(tmp_path, stream)


def test_ingest_full_rate_skips_sustained(tmp_path):
    """Skips of 14 tags in every full-size round at one beat per cycle, ring head close behind.

    The bucket refills 21 tokens a round, so every skip creates its rounds
    and none overflows.
    """
    stream = IngestStream(1152, 576, 576, seed=30, gap=15, interval=20, burst=15)
    tag = 0x8000
    for r in range(12):
        stream.send(stream.round_beats(tag))
        stream.set_head(max(0, stream.model.entered - 4))
        tag += 15
    stream.idle(60)
    assert run_ingest(tmp_path, stream) == 1 + 11 * 15
    faults = stream.model.faults
    assert faults["MISSING"] == 11 * 14 and faults["OVERFLOW"] == 0
    assert faults["CORRUPT_TAG"] == 0
