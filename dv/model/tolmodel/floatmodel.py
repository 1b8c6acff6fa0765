# =============================================================================
# floatmodel.py : float64 twin of the decoder and failure-rate sweep
# =============================================================================
"""Float64 twin of the Toliman-BP decoder and the logical failure sweep.

The twin runs the schedule code of ``decoder`` (layers, flooding, runs,
restarts, decimation, best state, oscillation) with float64 arithmetic:
LLRs in nats from the unquantized noise coefficient c = pi / (2 sigma^2),
messages without saturation or rounding, the exact box-plus and the exact
normalization ALPHA / 16 and damping (8 - BETA) / 8. A decimated prior is
set to +/-FIXED, large enough to dominate every message, and decimation
candidates are ranked on the full |L| because the 255 cap belongs to the
integer format.

With OSD enabled both sides run ``osd.post_process`` after an unconverged
decode, the float side ordering its cluster on float magnitudes.

Logical failure of a window
---------------------------
Both decoders slide over the same ground truth of ``stim.generate``. After
window k has committed the rounds up to r, the residual of type p is

    rho = E_p(r) xor F_p

with E_p(r) the true running data error and F_p the Pauli frame of the
type (the xor of every committed net correction of the stream). Its
syndrome H_p rho equals the difference between the true measurement error
of round r and the committed boundary flips (the carry-in of the next
window), so rho is in general not a logical operator yet. It is closed by
the minimum-weight correction c of that syndrome, as a later decoder with
perfect information would do, and the logical state of the window is

    lambda_k(p) = parity((rho xor c) & mask_i)   for i < K.

Window k fails when lambda_k differs from lambda_(k-1) in either type
(lambda_(-1) = 0), so a boundary mismatch handed on through the carry-in
is not a failure by itself, a logical flip is counted once, in the window
that commits it, and the sum over a stream equals the logical flips of the
stream as judged after a perfect final round.

The closure is exact when rho, reduced by stabilizer generators (rows of
H_q, q the other type), has weight at most (d - 1) / 2 (then c is rho), or
when a correction of weight at most min(4, (d - 1) / 2) exists (searched
with tables of the weight-1 and weight-2 syndromes), because two
corrections of one syndrome in different classes weigh at least d
together. Codes of at most 16 qubits
are searched exhaustively. In any other case the state is unresolved: the
window is counted as unresolved, not as failed, and the next resolved
state is compared with the last resolved one, so a failure is charged to
the window in which the residual resolves into another class. A stream
that ends (or a sweep that stops) with an unresolved type counts one
failure more.
"""

from __future__ import annotations

import itertools
import math
import time
from dataclasses import dataclass, field

import numpy as np

from . import bitexact
from . import decoder as decoder_module
from . import osd as osd_module
from .decoder import DecodeConfig, WindowGraph, _extrinsic, _other_min
from .fixed import llr_int, wrap13

FIXED = 1.0e4
FINITE = 1.0e12

DISTANCE = {"gross": 12, "bb72": 6, "bb288": 18, "toric8": 2, "cube8": 2}


# =============================================================================
# Float arithmetic
# =============================================================================

def box_plus_float(a, b):
    """2 atanh(tanh(a/2) tanh(b/2)), in its overflow-free form."""
    sign = np.sign(a) * np.sign(b)
    return (sign * np.minimum(np.abs(a), np.abs(b))
            + np.log1p(np.exp(-np.abs(a + b)))
            - np.log1p(np.exp(-np.abs(a - b))))


def min_sum_float(q, d, alpha):
    q = np.asarray(q, dtype=np.float64)
    if q.shape[1] < 2:
        return np.zeros_like(q)
    negative = q < 0
    magnitude = alpha / 16.0 * _other_min(np.abs(q))
    parity = (negative.sum(axis=1) & 1).astype(bool) ^ np.asarray(d, bool)
    flip = parity[:, None] ^ negative
    return np.where(flip, -magnitude, magnitude)


def sum_product_float(q, d):
    q = np.asarray(q, dtype=np.float64)
    if q.shape[1] < 2:
        return np.zeros_like(q)
    value = _extrinsic(q, box_plus_float)
    return np.where(np.asarray(d, bool)[:, None], -value, value)


class FloatArithmetic:
    dtype = np.float64
    fixed = FIXED
    kernel_mode = 1

    def __init__(self, config):
        self.config = config

    def split(self, posterior, message):
        extrinsic = np.minimum(np.maximum(posterior - message, -FINITE),
                               FINITE)
        return extrinsic, extrinsic

    def check(self, q, d):
        if self.config.sum_product:
            return sum_product_float(q, d)
        return min_sum_float(q, d, self.config.alpha)

    def damp(self, old, new):
        return old + (8 - self.config.beta) / 8.0 * (new - old)

    def write(self, extrinsic, message):
        return np.minimum(np.maximum(extrinsic + message, -FINITE), FINITE)

    def accumulate(self, total, message):
        return np.minimum(np.maximum(total + message, -FINITE), FINITE)

    def rank(self, magnitude):
        return magnitude


def decode_float(graph, prior, detectors, config, budget=None):
    """Float64 decode of one window with the shared schedule."""
    return decoder_module.decode(graph, prior, detectors, config,
                                 FloatArithmetic(config), budget)


def llr_from_codes(codes, c, erased=None):
    """Float LLR (nats) of 16-bit sample codes, wrapped as in the design."""
    from .fixed import llr_float

    x = wrap13(np.asarray(codes, dtype=np.int64)) / 4096.0
    value = llr_float(x, c)
    if erased is not None:
        value = np.where(erased, 0.0, value)
    return value


# =============================================================================
# Logical closure
# =============================================================================

class LogicalJudge:
    """Logical class of a residual after minimum-weight closure."""

    def __init__(self, h, h_other, masks, distance):
        self.h = np.asarray(h, dtype=np.uint8)
        self.stabilizers = np.asarray(h_other, dtype=np.uint8)
        self.masks = np.asarray(masks, dtype=np.int64)
        self.distance = distance
        self.radius = max(0, (distance - 1) // 2)
        self.n = self.h.shape[1]
        self.columns = [self._pack(self.h[:, q]) for q in range(self.n)]
        self.table = None

    @staticmethod
    def _pack(bits):
        value = 0
        for i in np.flatnonzero(bits):
            value |= 1 << int(i)
        return value

    def _syndrome_tables(self):
        if self.table is None:
            table = {0: ()}
            for q in range(self.n):
                table.setdefault(self.columns[q], (q,))
            for q, r in itertools.combinations(range(self.n), 2):
                table.setdefault(self.columns[q] ^ self.columns[r], (q, r))
            self.table = table
            self.singles = [(self.columns[q], (q,)) for q in range(self.n)]
            self.pairs = [(s, v) for s, v in table.items() if len(v) == 2]
        return self.table

    def _reduce(self, rho):
        rho = rho.copy()
        weights = self.stabilizers.sum(axis=1).astype(np.int64)
        while len(weights):
            overlap = self.stabilizers.astype(np.int64) @ rho.astype(np.int64)
            gain = 2 * overlap - weights
            best = int(gain.argmax())
            if gain[best] <= 0:
                break
            rho ^= self.stabilizers[best]
        return rho

    def _correction(self, syndrome):
        if self.n <= 16:
            best = None
            for bits in range(1 << self.n):
                vector = [(bits >> q) & 1 for q in range(self.n)]
                value = 0
                for q in range(self.n):
                    if vector[q]:
                        value ^= self.columns[q]
                if value == syndrome and (best is None
                                          or sum(vector) < sum(best)):
                    best = vector
            return None if best is None else np.array(best, np.uint8)
        table = self._syndrome_tables()
        found = table.get(syndrome)
        if found is not None and len(found) > self.radius:
            found = None
        extra = [self.singles, self.pairs][:max(0, min(4, self.radius) - 2)]
        if found is None:
            for group in extra:
                for value, vector in group:
                    other = table.get(syndrome ^ value)
                    if other is not None:
                        found = tuple(set(vector) ^ set(other))
                        break
                if found is not None:
                    break
        if found is None:
            return None
        correction = np.zeros(self.n, dtype=np.uint8)
        for q in found:
            correction[q] ^= 1
        return correction

    def classify(self, rho):
        """K-bit class tuple of rho, or None when it cannot be resolved."""
        rho = np.asarray(rho, dtype=np.uint8) & 1
        syndrome = (self.h.astype(np.int64) @ rho.astype(np.int64)) & 1
        if not syndrome.any():
            closed = rho
        else:
            reduced = self._reduce(rho)
            if int(reduced.sum()) <= self.radius:
                return tuple([0] * len(self.masks))
            correction = self._correction(self._pack(syndrome))
            if correction is None:
                return None
            closed = rho ^ correction
        flips = (self.masks @ closed.astype(np.int64)) & 1
        return tuple(int(v) for v in flips)


# =============================================================================
# Sliding decoders over a ground-truth stream
# =============================================================================

@dataclass
class SweepResult:
    windows: int = 0
    failures: dict = field(default_factory=lambda: {"int": 0, "float": 0})
    unresolved: dict = field(default_factory=lambda: {"int": 0, "float": 0})
    unconverged: dict = field(default_factory=lambda: {"int": 0, "float": 0})
    seconds: float = 0.0
    settings: dict = field(default_factory=dict)

    def rate(self, kind):
        return self.failures[kind] / self.windows if self.windows else 0.0

    @property
    def ratio(self):
        return self.rate("int") / self.rate("float") \
            if self.failures["float"] else math.inf


def window_plan(rounds, w, c):
    """(first, length, commit) of every window of a drained stream."""
    plan = []
    first = 0
    while first + w <= rounds:
        plan.append((first, w, c))
        first += c
    if first < rounds:
        plan.append((first, rounds - first, rounds - first))
    return plan


def _loaded_model(code, tables, sigma, params, config_word):
    """BlockModel after loading the image, so the tables come from words."""
    from . import image

    writes = image.build_image(tables[0], tables[1], sigma[0], sigma[1],
                               params)
    registers = image.register_values(tables[0], tables[1],
                                      crc=image.crc_of(writes))
    registers += [(bitexact.REG_CFG_ALGO, config_word[0]),
                  (bitexact.REG_CFG_ITER, config_word[1])]
    txns, cycle = bitexact.image_transactions(writes, registers)
    txns.append(bitexact.RegWrite(cycle, bitexact.REG_CTRL, 0x8))
    model = bitexact.BlockModel(params, debug=False).run(txns)
    if not model.tables_valid:
        raise RuntimeError(f"image refused, reason {model.refusal}")
    return model


def algo_words(config):
    algo = (int(config.sum_product) | (int(config.flooding) << 1)
            | (int(config.osd) << 2) | (config.alpha << 4)
            | (config.beta << 12))
    iters = config.cap | (config.restarts << 8) | (config.osc << 16)
    return algo, iters


class _Sweeper:
    """Loaded model, judges and graphs of one sweep, one per process."""

    def __init__(self, code_name, sigma, config, w, c, params, tables,
                 distance, seed, rounds_per_stream):
        from . import codes, stim

        self.code = codes.get(code_name)
        self.sigma = sigma
        self.config = config
        self.w, self.c = w, c
        self.seed = seed
        self.rounds = rounds_per_stream
        sigma_arrays = [stim.sigma_array(self.code, p, sigma, sigma)
                        for p in (0, 1)]
        self.model = _loaded_model(self.code, tables, sigma_arrays, params,
                                   algo_words(config))
        self.judges = [LogicalJudge(self.code.h(p), self.code.h(1 - p),
                                    self.code.masks(p), distance)
                       for p in (0, 1)]
        self.graphs = {}

    def stream(self, job):
        from . import stim

        number, limit, keep, kinds, keep_inputs = job
        stimulus = stim.generate(self.code, self.rounds, self.seed + number,
                                 sigma_x=self.sigma, sigma_z=self.sigma)
        part = SweepResult()
        trace = [] if keep else None
        inputs = [] if keep_inputs else None
        _sweep_stream(stimulus, self.model, self.judges, self.graphs,
                      self.config, self.w, self.c, limit, part, trace, number,
                      kinds, inputs)
        return part, trace, inputs


_WORKER = None


def _worker_init(arguments):
    global _WORKER
    _WORKER = _Sweeper(*arguments)


def _worker_stream(job):
    return _WORKER.stream(job)


def compare_failure_rates(windows, code_name="gross", sigma=0.3,
                          config=None, w=12, c=6, rounds_per_stream=302,
                          seed=None, distance=None, params=None,
                          tables=None, progress=None, trace=None, workers=1,
                          kinds=("int", "float"), inputs=None):
    """Run both decoders over ``windows`` windows of stim ground truth.

    Streams of ``rounds_per_stream`` rounds are drawn from consecutive
    seeds starting at ``seed`` (default SEEDS["stats"]) and drained at their
    end. The bit-exact side uses the tables decoded from the image words by
    BlockModel, integer LLRs of the noise table entries and the integer
    decoder. The float side uses float LLRs of the same codes with the
    exact c and the float twin. Streams run in ``workers`` processes and
    the result does not depend on their number. Returns a SweepResult.
    When ``trace`` is a list, (kind, stream, window, type, net correction)
    is appended to it for every decoded window. ``kinds`` selects the
    decoders that run, and the failures of a decoder left out stay 0. When
    ``inputs`` is a list, a WindowInputs of every window of type X and Z is
    appended to it, with the bit-exact decoder's result.
    """
    from . import compiler, stim

    started = time.time()
    config = config or DecodeConfig()
    params = params or compiler.Params()
    if tables is None:
        from . import codes

        tables = compiler.compile_pair(codes.get(code_name), w=w, c=c,
                                       params=params)
    distance = distance or DISTANCE.get(code_name, 3)
    seed = stim.SEEDS["stats"] if seed is None else seed
    arguments = (code_name, sigma, config, w, c, params, tables, distance,
                 seed, rounds_per_stream)
    result = SweepResult(settings=dict(code=code_name, sigma=sigma, w=w, c=c,
                                       config=config, seed=seed,
                                       rounds_per_stream=rounds_per_stream,
                                       distance=distance))
    per_stream = len(window_plan(rounds_per_stream, w, c))
    jobs = []
    for number in range(-(-windows // per_stream)):
        jobs.append((number, min(per_stream, windows - number * per_stream),
                     trace is not None, tuple(kinds), inputs is not None))

    def merge(outcome):
        part, lines, windows_in = outcome
        result.windows += part.windows
        for kind in ("int", "float"):
            result.failures[kind] += part.failures[kind]
            result.unresolved[kind] += part.unresolved[kind]
            result.unconverged[kind] += part.unconverged[kind]
        if trace is not None:
            trace.extend(lines)
        if inputs is not None:
            inputs.extend(windows_in)
        if progress:
            progress(result)

    if workers > 1:
        from concurrent.futures import ProcessPoolExecutor

        with ProcessPoolExecutor(workers, initializer=_worker_init,
                                 initargs=(arguments,)) as pool:
            for outcome in pool.map(_worker_stream, jobs):
                merge(outcome)
    else:
        sweeper = _Sweeper(*arguments)
        for job in jobs:
            merge(sweeper.stream(job))
    result.seconds = time.time() - started
    return result


@dataclass
class WindowInputs:
    """Inputs of one window of the bit-exact sweep and its decode."""

    stream: int
    window: int
    ptype: int
    first: int
    length: int
    prior: np.ndarray
    detectors: np.ndarray
    result: object


def _sweep_stream(stimulus, model, judges, graphs, config, w, c, limit,
                  result, trace, number, kinds=("int", "float"),
                  inputs=None):
    cfg = model.config
    n = cfg.n
    rounds = stimulus.settings["rounds"]
    llr = {}
    for p in (0, 1):
        truth = stimulus.truth[p]
        erased = truth["clip"] | truth["leak"]
        noise = model.tables[p].noise[None, :]
        ints = llr_int(wrap13(truth["code"]), noise)
        llr["int", p] = np.where(erased, 0, ints)
        c_exact = math.pi / (2.0 * stimulus.sigma[p] ** 2)
        llr["float", p] = llr_from_codes(truth["code"], c_exact[None, :],
                                         erased)

    state = {}
    for kind in kinds:
        for p in (0, 1):
            state[kind, p] = dict(frame=np.zeros(n, np.uint8),
                                  carry=np.zeros(cfg.m[p], np.uint8),
                                  reference=tuple([0] * len(judges[p].masks)),
                                  pending=False)
    for window, (first, length, commit) in enumerate(
            window_plan(rounds, w, c)):
        if limit <= 0:
            break
        limit -= 1
        result.windows += 1
        last = first + commit - 1
        for kind in kinds:
            failed = unresolved = unconverged = False
            for p in (0, 1):
                m = cfg.m[p]
                key = (p, length)
                if key not in graphs:
                    graphs[key] = WindowGraph(model.tables[p].engine, length)
                slot = state[kind, p]
                rows = llr[kind, p]
                prior, detectors = bitexact.window_inputs(
                    rows[first:first + length],
                    rows[first - 1] if first else None, n, m, slot["carry"])
                if kind == "int":
                    out = decoder_module.decode(graphs[key], prior, detectors,
                                                config)
                    if inputs is not None:
                        inputs.append(WindowInputs(
                            number, window, p, first, length,
                            np.asarray(prior), np.asarray(detectors), out))
                else:
                    out = decode_float(graphs[key], prior, detectors, config)
                if config.osd:
                    osd_module.post_process(graphs[key], out, detectors,
                                            commit, model.tables[p].columns)
                unconverged |= not out.converged
                _, _, net, boundary, _ = bitexact.commit_state(
                    out.state, n, m, length, commit, model.tables[p].masks)
                slot["frame"] ^= net
                slot["carry"] = boundary
                if trace is not None:
                    trace.append((kind, number, window, p, net.copy()))
                rho = stimulus.truth[p]["E"][last] ^ slot["frame"]
                label = judges[p].classify(rho)
                slot["pending"] = label is None
                if label is None:
                    unresolved = True
                elif label != slot["reference"]:
                    failed = True
                    slot["reference"] = label
            result.failures[kind] += failed
            result.unresolved[kind] += unresolved
            result.unconverged[kind] += unconverged
    for kind in kinds:
        result.failures[kind] += any(state[kind, p]["pending"]
                                     for p in (0, 1))


def main(argv=None):
    import argparse

    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--windows", type=int, default=20000)
    parser.add_argument("--code", default="gross")
    parser.add_argument("--sigma", type=float, default=0.3)
    parser.add_argument("--sum-product", action="store_true")
    parser.add_argument("--flooding", action="store_true")
    parser.add_argument("--restarts", type=int, default=0)
    parser.add_argument("--osc", type=int, default=0)
    parser.add_argument("--osd", action="store_true")
    parser.add_argument("--seed", type=lambda v: int(v, 0), default=None)
    parser.add_argument("--workers", type=int, default=1)
    args = parser.parse_args(argv)
    config = DecodeConfig(sum_product=args.sum_product,
                          flooding=args.flooding, restarts=args.restarts,
                          osc=args.osc, osd=args.osd)

    def progress(result):
        print(f"{result.windows} windows: int {result.failures['int']} "
              f"float {result.failures['float']}", flush=True)

    result = compare_failure_rates(args.windows, args.code, args.sigma,
                                   config, seed=args.seed, progress=progress,
                                   workers=args.workers)
    print(f"code {args.code} sigma {args.sigma} windows {result.windows}")
    for kind in ("int", "float"):
        print(f"{kind:6s} failures {result.failures[kind]:6d} "
              f"rate {result.rate(kind):.5f} "
              f"unresolved {result.unresolved[kind]} "
              f"unconverged {result.unconverged[kind]}")
    print(f"ratio {result.ratio:.3f} in {result.seconds:.0f} s")


if __name__ == "__main__":
    main()
