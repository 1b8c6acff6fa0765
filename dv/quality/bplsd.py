# =============================================================================
# bplsd.py : ldpc package's BP+LSD over the sweep's windows
# =============================================================================
"""The ldpc package's BpLsdDecoder slid over the ground truth of the sweep.

Streams, windows, float priors, detectors, commits, Pauli frames and the
logical judge are those of ``floatmodel.compare_failure_rates``, so the
windows are the sweep's own and a failure is counted by the same rule.
Only the window decode differs. Each window is decoded on its spacetime
check matrix, whose check (j, t) holds the data columns of row j in round
t and the measurement errors f(j, t - 1) and f(j, t), with the variables
in the order of the model's priors.
"""

import math
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np
import scipy.sparse

from tolmodel import bitexact, codes, floatmodel, osd, stim

# Run the BP part as the reset configuration runs its own: normalized min-sum
# with ALPHA 12 / 16, a serial schedule and the iteration cap of 24.
SETTINGS = dict(bp_method="minimum_sum", ms_scaling_factor=12 / 16, schedule="serial",
                max_iter=24, lsd_method="LSD_0", lsd_order=0)
ROUNDS_PER_STREAM = 302
SMALLEST = 1.0e-12


def window_matrix(rows, n, m, length):
    """Sparse spacetime check matrix of one window of one type."""
    entries = []
    for t in range(length):
        for j in range(m):
            for variable in osd.check_variables((j, t), rows):
                entries.append((t * m + j, osd.flat_index(variable, n, m, length)))
    row, column = zip(*entries)
    return scipy.sparse.csr_matrix((np.ones(len(row), np.uint8), (row, column)),
                                   shape=(m * length, (n + m) * length))


class Slider:
    """Decoders, matrices and judges of one process."""

    def __init__(self, code_name, masks, sigma, w, c, seed):
        import ldpc

        self.code = codes.get(code_name)
        self.masks = masks
        self.sigma, self.w, self.c, self.seed = sigma, w, c, seed
        distance = floatmodel.DISTANCE.get(code_name, 3)
        self.judges = [floatmodel.LogicalJudge(self.code.h(p), self.code.h(1 - p),
                                               self.code.masks(p), distance)
                       for p in (0, 1)]
        self.rows = [osd.rows_of_h(self.code.h(p)) for p in (0, 1)]
        self.ldpc = ldpc
        self.decoders = {}

    def decoder(self, p, length):
        key = (p, length)
        if key not in self.decoders:
            matrix = window_matrix(self.rows[p], self.code.n, self.code.m(p), length)
            coder = self.ldpc.BpLsdDecoder(matrix, error_rate=0.01, **SETTINGS)
            self.decoders[key] = (matrix, coder)
        return self.decoders[key]

    def decode(self, p, length, prior, detectors):
        """Decision of every variable, and whether BP converged."""
        matrix, coder = self.decoder(p, length)
        hard = (prior < 0).astype(np.uint8)
        probability = 1.0 / (1.0 + np.exp(np.minimum(np.abs(prior), 700.0)))
        coder.update_channel_probs(np.clip(probability, SMALLEST, 0.5))
        syndrome = (detectors.astype(np.uint8) ^ (matrix @ hard)) & 1
        state = hard ^ coder.decode(syndrome.astype(np.uint8)).astype(np.uint8)
        if (((matrix @ state) & 1) != detectors).any():
            raise RuntimeError("BpLsdDecoder left a check unsatisfied")
        return state, bool(coder.converge)

    def stream(self, job):
        number, limit = job
        n = self.code.n
        stimulus = stim.generate(self.code, ROUNDS_PER_STREAM, self.seed + number,
                                 sigma_x=self.sigma, sigma_z=self.sigma)
        llr = []
        for p in (0, 1):
            truth = stimulus.truth[p]
            exact = math.pi / (2.0 * stimulus.sigma[p] ** 2)
            llr.append(floatmodel.llr_from_codes(truth["code"], exact[None, :],
                                                 truth["clip"] | truth["leak"]))
        state = [dict(frame=np.zeros(n, np.uint8), carry=np.zeros(self.code.m(p), np.uint8),
                      reference=tuple([0] * len(self.judges[p].masks)), pending=False)
                 for p in (0, 1)]
        windows = failures = unresolved = unconverged = 0
        plan = floatmodel.window_plan(ROUNDS_PER_STREAM, self.w, self.c)
        for first, length, commit in plan[:limit]:
            windows += 1
            failed = open_state = not_converged = False
            last = first + commit - 1
            for p in (0, 1):
                m = self.code.m(p)
                slot = state[p]
                prior, detectors = bitexact.window_inputs(
                    llr[p][first:first + length], llr[p][first - 1] if first else None,
                    n, m, slot["carry"])
                decision, converged = self.decode(p, length, np.asarray(prior),
                                                  np.asarray(detectors, bool))
                not_converged |= not converged
                _, _, net, boundary, _ = bitexact.commit_state(
                    decision, n, m, length, commit, self.masks[p])
                slot["frame"] ^= net
                slot["carry"] = boundary
                label = self.judges[p].classify(stimulus.truth[p]["E"][last] ^ slot["frame"])
                slot["pending"] = label is None
                if label is None:
                    open_state = True
                elif label != slot["reference"]:
                    failed = True
                    slot["reference"] = label
            failures += failed
            unresolved += open_state
            unconverged += not_converged
        failures += any(slot["pending"] for slot in state)
        return windows, failures, unresolved, unconverged


_SLIDER = None


def _start(arguments):
    global _SLIDER
    _SLIDER = Slider(*arguments)


def _stream(job):
    return _SLIDER.stream(job)


def failure_rate(windows, code_name, tables, sigma, w, c, workers, progress=None):
    """(windows, failures, unresolved, unconverged, seconds) of BP+LSD.

    The tables are compiled by the caller, because the MIP solver of the
    compiler hangs in a process forked after it has run.
    """
    started = time.time()
    per_stream = len(floatmodel.window_plan(ROUNDS_PER_STREAM, w, c))
    jobs = [(number, min(per_stream, windows - number * per_stream))
            for number in range(-(-windows // per_stream))]
    arguments = (code_name, [table.masks for table in tables], sigma, w, c, stim.SEEDS["stats"])
    totals = np.zeros(4, np.int64)
    with ProcessPoolExecutor(workers, initializer=_start, initargs=(arguments,)) as pool:
        for outcome in pool.map(_stream, jobs):
            totals += outcome
            if progress:
                progress(*totals)
    return (*map(int, totals), time.time() - started)
