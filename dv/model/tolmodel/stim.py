# =============================================================================
# stim.py : GKP sample stream generator with fault injection
# =============================================================================
"""Input stream of GKP samples with ground truth and injected faults.

Noise model
    Each type p (0 X, 1 Z) is drawn independently for every round t. A data
    mode q takes a shift delta(q, t) ~ Normal(0, sigma_q^2) in units of
    sqrt(pi), its error is e(q, t) = parity(round(delta)) and its sample is
    x = delta. Ancilla j measures the true syndrome s(j, t) = (H_p E_t)_j,
    where E_t is the xor of e(., t') over every t' <= t since the start of
    the stream. Its sample is y = s(j, t) + eps(j, t) with
    eps ~ Normal(0, sigma_j^2), and its measurement error is
    f(j, t) = parity(round(eps)). A sample is coded as
    clip(round(4096 v), -32768, 32767) in 16-bit two's complement. A
    fraction ``clip_rate`` of the samples carries the clip flag with the code
    saturated to +/-32767 (sign of the sample), and a fraction ``leak_rate``
    carries the leak flag with the code unchanged.

Beats
    A round of type p is sent as ceil((N + M_p) / 8) beats with sample
    indices 0, 8, 16, ... (lane i holds sample index + i, lanes past
    N + M_p carry 0), the X beats before the Z beats. tdata lane i sits in
    [16i + 15 : 16i]. tuser holds the round tag in [15:0] (mod 2^16), the
    type in [17:16], the sample index of lane 0 in [28:18], the clip flags
    in [36:29] and the leak flags in [44:37]. tlast is set on the last Z
    beat of a round when ``tlast`` is true.

Timing
    Round r is sent as a burst of back-to-back beats starting at cycle
    ``start_cycle + r * round_period`` (default period 768). ``beat_gap``
    adds fixed idle cycles between beats, and ``gap_prob`` inserts one idle
    cycle before a beat with that probability. A burst that runs past the
    start of the next round pushes that round back, so cycles never repeat.

Faults
    Each fault is a ``Fault(name, round, ...)`` and is listed in
    ``Stimulus.injected``. The ground truth keeps the noise of every round,
    including the rounds a fault hides from the decoder.

=================  ==========================================================
Name               Effect on round r
=================  ==========================================================
missing            no beat of round r is sent
repeated           round r is sent again 8 cycles after its burst, same tag
late               round r is sent after round r + lag (an old tag later)
out_of_order       rounds r and r + 1 exchange their send times
corrupt_tag        tag bit ``bit`` of beat ``beat`` is inverted
tag_jump           tags of rounds >= r advance by ``value`` (default 5)
tag_restart        tags restart at 0 from round r
tag_rapid          beat i of round r carries tag(r) + i
partial            ``count`` beats from beat ``beat`` are dropped
all_clipped        every sample of both types is clipped
dup_beat           beat ``beat`` is sent twice back to back
malformed_type     extra beat after beat ``beat`` with type ``value`` (2, 3)
malformed_align    extra beat with sample index 8 beat + 3
malformed_range    extra beat with a sample index at or past N + M_p
=================  ==========================================================

Beat numbers count the X beats first and then the Z beats of the round.
Everything is reproducible from the seed, and ``SEEDS`` names the seeds the
tests use. Separate generator streams are spawned for the noise, the flags
and the timing, so a change of flags or timing leaves the noise unchanged.

The testbench file (``write_stim_file``) has one line per beat, in send
order: ``B <cycle decimal> <tdata hex, 32 digits> <tuser hex, 12 digits>
<tlast 0 or 1>``.
"""

from __future__ import annotations

import math
from dataclasses import dataclass, field
from typing import NamedTuple

import numpy as np
from scipy.stats import norm

SEEDS = {
    "nominal": 0x7011_0001,
    "faults":  0x7011_0002,
    "stats":   0x7011_0003,
    "clip":    0x7011_0004,
    "small":   0x7011_0005,
    "timing":  0x7011_0006,
}

FAULTS = (
    "missing", "repeated", "late", "out_of_order", "corrupt_tag", "tag_jump",
    "tag_restart", "tag_rapid", "partial", "all_clipped", "dup_beat",
    "malformed_type", "malformed_align", "malformed_range",
)

TU_TAG_LSB = 0
TU_TYPE_LSB = 16
TU_IDX_LSB = 18
TU_CLIP_LSB = 29
TU_LEAK_LSB = 37
TAG_MOD = 1 << 16
SAMPLE_SCALE = 4096
CODE_MAX = 32767
CODE_MIN = -32768
REPEAT_GAP = 8


class Beat(NamedTuple):
    cycle: int
    tdata: int
    tuser: int
    tlast: int


@dataclass
class Fault:
    """One injected fault, see the module table for the fields used."""

    name: str
    round: int
    beat: int = 0
    count: int = 1
    bit: int = 0
    lag: int = 2
    value: int = 0

    def __post_init__(self):
        if self.name not in FAULTS:
            raise ValueError(f"unknown fault {self.name!r}")


@dataclass
class Stimulus:
    """Beat list, per-beat origin and ground truth of one stream.

    ``truth[p]`` holds, for type p, the arrays ``e`` and ``delta`` (rounds x
    N), ``f``, ``s`` and ``eps`` (rounds x M), and ``code``, ``clip`` and
    ``leak`` (rounds x (N + M)). ``tags[r]`` is the tag round r carries
    before beat-level faults. ``origin[i]`` describes beat i (round, type,
    beat number, fault name or None).
    """

    beats: list
    origin: list
    truth: dict
    tags: list
    injected: list
    sigma: dict
    settings: dict = field(default_factory=dict)


# =============================================================================
# Field helpers
# =============================================================================

def make_tuser(tag, ptype, index, clip=0, leak=0) -> int:
    return ((tag % TAG_MOD) << TU_TAG_LSB) | ((ptype & 3) << TU_TYPE_LSB) \
        | ((index & 0x7FF) << TU_IDX_LSB) | ((clip & 0xFF) << TU_CLIP_LSB) \
        | ((leak & 0xFF) << TU_LEAK_LSB)


def split_tuser(tuser) -> dict:
    """Fields of a tuser value."""
    return {
        "tag": (tuser >> TU_TAG_LSB) & 0xFFFF,
        "type": (tuser >> TU_TYPE_LSB) & 0x3,
        "index": (tuser >> TU_IDX_LSB) & 0x7FF,
        "clip": (tuser >> TU_CLIP_LSB) & 0xFF,
        "leak": (tuser >> TU_LEAK_LSB) & 0xFF,
    }


def pack_lanes(codes) -> int:
    data = 0
    for lane, code in enumerate(codes):
        data |= (int(code) & 0xFFFF) << (16 * lane)
    return data


def split_tdata(tdata) -> list:
    """Signed 16-bit lane codes of a tdata value."""
    lanes = []
    for lane in range(8):
        value = (tdata >> (16 * lane)) & 0xFFFF
        lanes.append(value - 0x10000 if value & 0x8000 else value)
    return lanes


def sample_code(values) -> np.ndarray:
    """16-bit sample codes with 12 fractional bits, rounded to nearest."""
    scaled = np.floor(np.asarray(values, dtype=float) * SAMPLE_SCALE + 0.5)
    return np.clip(scaled, CODE_MIN, CODE_MAX).astype(np.int64)


def beats_per_type(n, m) -> int:
    return -(-(n + m) // 8)


def parity_error_rate(sigma) -> float:
    """P(round(x) is odd) for x ~ Normal(0, sigma^2)."""
    total = 0.0
    limit = int(math.ceil(12 * sigma)) + 2
    for k in range(1, limit + 1, 2):
        mass = norm.cdf((k + 0.5) / sigma) - norm.cdf((k - 0.5) / sigma)
        total += 2 * mass
    return total


def sigma_array(code, ptype, data=0.3, ancilla=0.3) -> np.ndarray:
    """Per-sample sigma of type ptype, data modes first, then ancillas."""
    n = code.n
    m = code.m(ptype)
    sigma = np.empty(n + m)
    sigma[:n] = data
    sigma[n:] = ancilla
    return sigma


# =============================================================================
# Noise
# =============================================================================

def _noise(code, ptype, rounds, sigma, rng):
    h = code.h(ptype).astype(np.int64)
    n = code.n
    m = h.shape[0]
    delta = rng.standard_normal((rounds, n)) * sigma[:n]
    eps = rng.standard_normal((rounds, m)) * sigma[n:]
    e = (np.floor(delta + 0.5).astype(np.int64) & 1).astype(np.uint8)
    f = (np.floor(eps + 0.5).astype(np.int64) & 1).astype(np.uint8)
    running = np.bitwise_xor.accumulate(e, axis=0)
    s = ((running.astype(np.int64) @ h.T) & 1).astype(np.uint8)
    values = np.hstack([delta, s + eps])
    return {"delta": delta, "eps": eps, "e": e, "f": f, "s": s,
            "E": running, "value": values, "code": sample_code(values)}


def _flags(truth, clip_rate, leak_rate, rng):
    shape = truth["code"].shape
    clip = rng.random(shape) < clip_rate
    leak = rng.random(shape) < leak_rate
    truth["clip"] = clip
    truth["leak"] = leak
    saturated = np.where(truth["value"] >= 0, CODE_MAX, -CODE_MAX)
    truth["code"] = np.where(clip, saturated, truth["code"])


# =============================================================================
# Generator
# =============================================================================

def _round_beats(truth, ptype, r, tag, n, m, tlast_on):
    total = n + m
    count = beats_per_type(n, m)
    beats = []
    for b in range(count):
        index = 8 * b
        lanes = [0] * 8
        clip = leak = 0
        for lane in range(8):
            sample = index + lane
            if sample < total:
                lanes[lane] = int(truth["code"][r, sample])
                clip |= int(truth["clip"][r, sample]) << lane
                leak |= int(truth["leak"][r, sample]) << lane
        beats.append({"type": ptype, "index": index, "lanes": lanes,
                      "clip": clip, "leak": leak, "tag": tag,
                      "tlast": 0, "round": r, "beat": None, "fault": None})
    if tlast_on and ptype == 1 and beats:
        beats[-1]["tlast"] = 1
    return beats


def _as_fault(item):
    if isinstance(item, Fault):
        return item
    if isinstance(item, dict):
        return Fault(**item)
    return Fault(*item)


def generate(code, rounds, seed, sigma_x=0.3, sigma_z=0.3, faults=(),
             round_period=768, start_cycle=0, beat_gap=0, gap_prob=0.0,
             tlast=True, tag_start=0, clip_rate=0.0, leak_rate=0.0):
    """Generate a stream of ``rounds`` rounds of both types."""
    faults = [_as_fault(item) for item in faults]
    noise_rng, flag_rng, time_rng = (np.random.default_rng([seed, stream])
                                     for stream in range(3))
    n = code.n
    sigma = {}
    truth = {}
    for ptype, given in ((0, sigma_x), (1, sigma_z)):
        size = n + code.m(ptype)
        values = np.broadcast_to(np.asarray(given, dtype=float), (size,))
        sigma[ptype] = values.copy()
        truth[ptype] = _noise(code, ptype, rounds, sigma[ptype], noise_rng)
    for ptype in (0, 1):
        _flags(truth[ptype], clip_rate, leak_rate, flag_rng)

    injected = []

    def note(fault, **details):
        record = {"name": fault.name, "round": fault.round}
        record.update(details)
        injected.append(record)

    # round tags
    tags = [(tag_start + r) % TAG_MOD for r in range(rounds)]
    for fault in faults:
        if fault.name == "tag_jump":
            jump = fault.value or 5
            for r in range(fault.round, rounds):
                tags[r] = (tags[r] + jump) % TAG_MOD
            note(fault, jump=jump)
        elif fault.name == "tag_restart":
            for r in range(fault.round, rounds):
                tags[r] = (r - fault.round) % TAG_MOD
            note(fault, tag=0)

    # clipped rounds, before the beats are cut
    for fault in faults:
        if fault.name == "all_clipped":
            for ptype in (0, 1):
                data = truth[ptype]
                data["clip"][fault.round] = True
                data["code"][fault.round] = np.where(
                    data["value"][fault.round] >= 0, CODE_MAX, -CODE_MAX)
            note(fault)

    # beats per round
    bursts = []
    for r in range(rounds):
        beats = []
        for ptype in (0, 1):
            beats += _round_beats(truth[ptype], ptype, r, tags[r], n,
                                  code.m(ptype), tlast)
        for number, beat in enumerate(beats):
            beat["beat"] = number
        bursts.append(beats)

    # beat-level faults
    for fault in faults:
        r = fault.round
        burst = bursts[r]
        if fault.name == "corrupt_tag":
            beat = burst[fault.beat]
            beat["tag"] ^= 1 << fault.bit
            beat["fault"] = fault.name
            note(fault, beat=fault.beat, tag=beat["tag"])
        elif fault.name == "tag_rapid":
            for offset, beat in enumerate(burst):
                beat["tag"] = (tags[r] + offset) % TAG_MOD
                beat["fault"] = fault.name
            note(fault, first=tags[r], last=(tags[r] + len(burst) - 1) % TAG_MOD)
        elif fault.name == "partial":
            dropped = burst[fault.beat:fault.beat + fault.count]
            del burst[fault.beat:fault.beat + fault.count]
            note(fault, beats=[beat["beat"] for beat in dropped])
        elif fault.name == "dup_beat":
            position = _find(burst, fault.beat)
            copy = dict(burst[position], fault=fault.name, extra=True)
            burst.insert(position + 1, copy)
            note(fault, beat=fault.beat)
        elif fault.name.startswith("malformed_"):
            position = _find(burst, fault.beat)
            extra = dict(burst[position], fault=fault.name, tlast=0,
                         extra=True)
            total = n + code.m(extra["type"])
            if fault.name == "malformed_type":
                extra["type"] = fault.value if fault.value in (2, 3) else 2
            elif fault.name == "malformed_align":
                extra["index"] = 8 * fault.beat + 3
            else:
                extra["index"] = 8 * beats_per_type(n, code.m(extra["type"]))
                if extra["index"] < total:
                    extra["index"] = total
            burst.insert(position + 1, extra)
            note(fault, beat=fault.beat, type=extra["type"],
                 index=extra["index"])

    # send order per round slot
    slots = [[r] for r in range(rounds)]
    for fault in faults:
        r = fault.round
        if fault.name == "missing":
            slots[r].remove(r)
            note(fault)
        elif fault.name == "repeated":
            slots[r].insert(slots[r].index(r) + 1, ("repeat", r))
            note(fault, tag=tags[r])
        elif fault.name == "late":
            target = r + fault.lag
            if fault.lag < 1 or target >= rounds:
                raise ValueError("late round must be sent before the end")
            slots[r].remove(r)
            slots[target].append(r)
            note(fault, sent_after=target, tag=tags[r])
        elif fault.name == "out_of_order":
            if r + 1 >= rounds:
                raise ValueError("out-of-order round needs a next round")
            slots[r], slots[r + 1] = slots[r + 1], slots[r]
            note(fault, swapped=r + 1)

    # cycles
    beats_out = []
    origin = []
    cycle = start_cycle
    for r in range(rounds):
        cycle = max(cycle, start_cycle + r * round_period)
        for position, entry in enumerate(slots[r]):
            repeat = isinstance(entry, tuple)
            source = entry[1] if repeat else entry
            if position:
                cycle += REPEAT_GAP
            for index, beat in enumerate(bursts[source]):
                if index:
                    cycle += 1 + beat_gap
                    if gap_prob and time_rng.random() < gap_prob:
                        cycle += 1
                tuser = make_tuser(beat["tag"], beat["type"], beat["index"],
                                   beat["clip"], beat["leak"])
                beats_out.append(Beat(cycle, pack_lanes(beat["lanes"]), tuser,
                                      beat["tlast"]))
                origin.append({"round": source, "type": beat["type"],
                               "beat": beat["beat"],
                               "fault": "repeated" if repeat else beat["fault"]})
            if bursts[source]:
                cycle += 1

    settings = dict(rounds=rounds, seed=seed, round_period=round_period,
                    start_cycle=start_cycle, beat_gap=beat_gap,
                    gap_prob=gap_prob, tlast=tlast, tag_start=tag_start,
                    clip_rate=clip_rate, leak_rate=leak_rate, code=code.name)
    return Stimulus(beats=beats_out, origin=origin, truth=truth, tags=tags,
                    injected=injected, sigma=sigma, settings=settings)


def _find(burst, number):
    for position, beat in enumerate(burst):
        if beat["beat"] == number and not beat.get("extra"):
            return position
    raise ValueError(f"beat {number} is not in the round")


# =============================================================================
# Testbench file
# =============================================================================

def write_stim_file(path, beats):
    """Write one B line per beat for the SystemVerilog testbench."""
    with open(path, "w") as handle:
        for beat in beats:
            handle.write(f"B {beat.cycle:d} {beat.tdata:032x} "
                         f"{beat.tuser:012x} {beat.tlast:d}\n")


def read_stim_file(path):
    """Parse a testbench stimulus file back into a beat list."""
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 5 or fields[0] != "B":
                raise ValueError(f"{path}:{number}: bad line {line!r}")
            beats.append(Beat(int(fields[1]), int(fields[2], 16),
                              int(fields[3], 16), int(fields[4])))
    return beats
