# =============================================================================
# test_model.py : reference model against independent references
# =============================================================================
"""Self-checking tests of the bit-exact block model and its float64 twin.

Expected values come from SciPy, galois (through gf2), hand-computed cases,
a scalar decoder written here from the decoding rules, and counts derived
by hand from the round-tag rules.
"""

import math
import sys
import zlib
from pathlib import Path

import numpy as np
import pytest
from scipy.special import logsumexp

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tolmodel import bitexact as bx  # noqa: E402
from tolmodel import codes, compiler, decoder, fixed, floatmodel  # noqa: E402
from tolmodel import gf2, image, osd, stim  # noqa: E402

SMALL = compiler.Params.small()
FULL = compiler.Params()
CTRL_ENABLE, CTRL_FLUSH, CTRL_DRAIN, CTRL_SWAP, CTRL_CRC_CLEAR = \
    1, 2, 4, 8, 16
PERIOD = 768


# =============================================================================
# Fixtures and stream helpers
# =============================================================================

@pytest.fixture(scope="module")
def toric():
    return codes.toric8()


@pytest.fixture(scope="module")
def small_tables(toric):
    return compiler.compile_pair(toric, w=3, c=1, params=SMALL)


@pytest.fixture(scope="module")
def gross():
    return codes.gross()


@pytest.fixture(scope="module")
def gross_tables(gross):
    return compiler.compile_pair(gross, w=12, c=6)


def sigma_pair(code, value=0.3):
    return [stim.sigma_array(code, p, value, value) for p in (0, 1)]


def setup(code, tables, params, regs=(), sigma=0.3, cycle=0):
    """Image, registers, swap and enable; returns (transactions, cycle)."""
    sx, sz = sigma_pair(code, sigma)
    writes = image.build_image(tables[0], tables[1], sx, sz, params)
    registers = image.register_values(tables[0], tables[1],
                                      crc=image.crc_of(writes))
    txns, cycle = bx.image_transactions(writes, list(registers) + list(regs),
                                        cycle)
    txns.append(bx.RegWrite(cycle, bx.REG_CTRL, CTRL_SWAP))
    txns.append(bx.RegWrite(cycle + 1, bx.REG_CTRL, CTRL_ENABLE))
    return txns, cycle + 4


def beats_of(stimulus):
    return [bx.StreamBeat(b.cycle, b.tdata, b.tuser, b.tlast)
            for b in stimulus.beats]


def run_small(toric, small_tables, rounds=10, faults=(), seed=None,
              drain=True, regs=(), model_options=None, **options):
    txns, cycle = setup(toric, small_tables, SMALL, regs)
    stimulus = stim.generate(toric, rounds, stim.SEEDS["small"]
                             if seed is None else seed, faults=faults,
                             start_cycle=cycle + 16, **options)
    txns += beats_of(stimulus)
    end = stimulus.beats[-1].cycle
    if drain:
        txns.append(bx.RegWrite(end + 600, bx.REG_CTRL,
                                CTRL_ENABLE | CTRL_DRAIN))
    model = bx.BlockModel(SMALL, **(model_options or {})).run(txns)
    model.finish(end + 100000)
    return model, stimulus


def run_transactions(txns, end, model_options=None):
    """Small-instance model over txns, with a drain at cycle end."""
    txns = txns + [bx.RegWrite(end, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN)]
    model = bx.BlockModel(SMALL, **(model_options or {})).run(txns)
    return model.finish(end + 100000)


def sent_llr(stimulus, ptype, number):
    """LLRs of a sent round, from its sample codes and the image noise."""
    truth = stimulus.truth[ptype]
    cq = image.noise_codes(stimulus.sigma[ptype])
    values = fixed.llr_int(fixed.wrap13(truth["code"][number]), cq)
    return np.where(truth["clip"][number] | truth["leak"][number], 0, values)


def check_rounds(model, stimulus, plan, lost=()):
    """Every model round holds the samples of its sent round.

    ``plan`` gives the sent round of each model round, None for an erased
    round, and ``lost`` the (model round, type, index) beats that must be
    erased.
    """
    rounds = model.stream.rounds
    assert len(rounds) == len(plan)
    for number, (round_, source) in enumerate(zip(rounds, plan)):
        assert round_.erased == (source is None)
        for ptype in (0, 1):
            want = np.zeros(len(round_.llr[ptype]), dtype=np.int64) \
                if source is None else sent_llr(stimulus, ptype, source)
            for where, lost_type, index in lost:
                if (where, lost_type) == (number, ptype):
                    want[index:index + 8] = 0
            assert round_.llr[ptype].tolist() == want.tolist(), \
                (number, ptype)


def counts(model, *names):
    values = model.counter_values
    return {name: values[name] for name in names}


def quiet(model, *allowed):
    """Every counter outside allowed (and UNCONVERGED) is zero."""
    skip = set(allowed) | {"UNCONVERGED"}
    return {k: v for k, v in model.counter_values.items()
            if k not in skip and v}


def committed_rounds(model):
    spans = []
    for view in model.windows:
        spans.extend(range(view.first, view.first + view.commit))
    return spans


def zero_round_beats(n, m_x, m_z, tag, cycle, codes_x=None, codes_z=None):
    """Beats of one round, built here from the beat format."""
    beats = []
    for ptype, m, values in ((0, m_x, codes_x), (1, m_z, codes_z)):
        total = n + m
        for index in range(0, total, 8):
            data = 0
            for lane in range(8):
                if index + lane < total and values is not None:
                    data |= (int(values[index + lane]) & 0xFFFF) << (16 * lane)
            tuser = (tag & 0xFFFF) | (ptype << 16) | (index << 18)
            beats.append(bx.StreamBeat(cycle, data, tuser, 0))
            cycle += 1
    beats[-1].tlast = 1
    return beats, cycle


# =============================================================================
# LLR and lse
# =============================================================================

def test_lse_tables_follow_formula():
    for frac, res in ((8, 5), (4, 4)):
        table = fixed.lse_table(frac, res)
        assert len(table) == 8 << res
        for i in range(len(table)):
            exact = math.log(1.0 + math.exp(-(i + 0.5) / 2 ** res)) * 2 ** frac
            assert table[i] == math.floor(exact + 0.5)
    # ln(1 + e^-(1/64)) 256 = 175.45 and ln(1 + e^-(1/32)) 16 = 10.84
    assert fixed.lse_table(8, 5)[0] == 175
    assert fixed.lse_table(4, 4)[0] == 11
    assert fixed.lse(100, 100, 8, 5) == 275
    assert fixed.lse(0, -2048, 8, 5) == 0
    assert fixed.lse(0, -2047, 8, 5) == int(fixed.lse_table(8, 5)[255])


def _ref_llr(x13, cq):
    table = [math.floor(math.log1p(math.exp(-(i + 0.5) / 32)) * 256 + 0.5)
             for i in range(256)]

    def lse(a, b):
        index = abs(a - b) >> 3
        return max(a, b) + (table[index] if index < 256 else 0)

    energy = {k: -((cq * (x13 + 4096 * k) ** 2) >> 24) for k in range(-2, 3)}
    even = lse(lse(energy[-2], energy[0]), energy[2])
    odd = lse(energy[-1], energy[1])
    return max(-511, min(511, (even - odd + 32) >> 6))


def test_llr_integer_formula_exact():
    # X = 0 at Cq = 4468: E = 0, -4468, -17872, odd = -4468 + 175
    assert fixed.llr_int(0, 4468) == (4293 + 32) >> 6 == 67
    rng = np.random.default_rng(stim.SEEDS["clip"])
    x13 = rng.integers(-4096, 4096, 3000)
    cq = rng.integers(fixed.NOISE_C_MIN, fixed.NOISE_C_MAX + 1, 3000)
    got = fixed.llr_int(x13, cq)
    want = [_ref_llr(int(x), int(c)) for x, c in zip(x13, cq)]
    assert got.tolist() == want


def test_llr_within_quarter_of_scipy():
    rng = np.random.default_rng(stim.SEEDS["nominal"])
    codes16 = np.concatenate([rng.integers(-32768, 32768, 3000),
                              np.array([0, 4095, 4096, -4096, 2048, -2048,
                                        8191, -8192, 32767, -32768])])
    worst = 0.0
    for sigma in np.linspace(0.15, 0.45, 9):
        c = math.pi / (2 * sigma ** 2)
        cq = fixed.clamp_noise(math.floor(c * 256 + 0.5))
        x13 = fixed.wrap13(codes16)
        got = fixed.llr_int(x13, np.full(len(x13), cq)) / 4.0
        x = x13 / 4096.0
        shifts = np.arange(-2, 3)
        energy = -c * (x[:, None] + shifts) ** 2
        want = (logsumexp(energy[:, shifts % 2 == 0], axis=1)
                - logsumexp(energy[:, shifts % 2 == 1], axis=1))
        inside = np.abs(want) <= 127.75
        worst = max(worst, float(np.max(np.abs(got - want)[inside])))
        assert np.all(np.abs(got - want)[inside] <= 0.25)
        assert np.all(np.sign(got[~inside]) == np.sign(want[~inside]))
        assert np.all(np.abs(got[~inside]) == 127.75)
    assert worst > 0.0
    assert fixed.wrap13(4096) == -4096 and fixed.wrap13(-4096) == -4096


# =============================================================================
# Check updates, hand-computed
# =============================================================================

def test_min_sum_hand_cases():
    def rows(q, d, alpha):
        return decoder.min_sum_int(np.array(q), np.array([d]), alpha).tolist()

    q = [[10, -6, 20, -3]]
    assert rows(q, 0, 12) == [[2, -2, 2, -4]]
    assert rows(q, 1, 12) == [[-2, 2, -2, 4]]
    assert rows(q, 0, 16) == [[3, -3, 3, -6]]
    assert rows([[-40]], 1, 12) == [[0]]


def test_sum_product_hand_cases():
    # 4 [+] 8 at 4 fraction bits is the copy, (32 + 2) >> 2 = 8 and 4
    assert decoder.sum_product_int(np.array([[4, 8]]), np.array([0])).tolist() \
        == [[8, 4]]
    # 32 [+] -48 = lse(0,-16) - lse(32,-48) = 5 - 32 = -27 -> -7
    # 16 [+] -48 = 2 - 16 = -14 -> -3, 16 [+] 32 = 49 - 37 = 12 -> 3
    q = np.array([[4, 8, -12]])
    assert decoder.sum_product_int(q, np.array([0])).tolist() == [[-7, -3, 3]]
    # negated before rounding, so -3 becomes 4 and 3 becomes -3
    assert decoder.sum_product_int(q, np.array([1])).tolist() == [[7, 4, -3]]
    single = decoder.sum_product_int(np.array([[9]]), np.array([0]))
    assert single.tolist() == [[0]]


def test_damping_hand_cases():
    # 10 + ((5 * -30) >>> 3) = 10 - 19
    assert int(decoder.damp_int(np.array(10), np.array(-20), 3)) == -9
    assert int(decoder.damp_int(np.array(100), np.array(127), 0)) == 127
    assert int(decoder.damp_int(np.array(-127), np.array(-127), 7)) == -127
    assert int(decoder.damp_int(np.array(0), np.array(-1), 7)) == -1


def test_float_box_plus_matches_tanh_rule():
    a = np.array([0.3, -2.0, 5.0, 40.0, -0.01])
    b = np.array([1.2, 0.7, -6.0, 35.0, 3.0])
    want = 2 * np.arctanh(np.tanh(a / 2) * np.tanh(b / 2))
    got = floatmodel.box_plus_float(a, b)
    assert np.allclose(got[:3], want[:3], atol=1e-12)
    # tanh(20) rounds to 1 in float64, so this case uses the closed form
    assert abs(got[3] - (35.0 - math.log1p(math.exp(-5.0)))) < 1e-9
    assert abs(got[4] - want[4]) < 1e-12


# =============================================================================
# Scalar reference decoder, written from the decoding rules
# =============================================================================

def _clamp(value, limit):
    return max(-limit, min(limit, value))


_REF_TABLE = [math.floor(math.log1p(math.exp(-(i + 0.5) / 16)) * 16 + 0.5)
              for i in range(128)]


def _ref_lse(a, b):
    d = abs(a - b)
    return max(a, b) + (_REF_TABLE[d] if d < 128 else 0)


def _ref_box(a, b):
    return _ref_lse(0, a + b) - _ref_lse(a, b)


def _ref_check(q, d, cfg):
    out = []
    n = len(q)
    for i in range(n):
        if n == 1:
            out.append(0)
        elif cfg.sum_product:
            left = None
            for k in range(i):
                left = 4 * q[k] if left is None else _ref_box(left, 4 * q[k])
            right = None
            for k in range(n - 1, i, -1):
                right = 4 * q[k] if right is None \
                    else _ref_box(4 * q[k], right)
            if left is None:
                value = right
            elif right is None:
                value = left
            else:
                value = _ref_box(left, right)
            out.append(_clamp(((-value if d else value) + 2) >> 2, 127))
        else:
            others = q[:i] + q[i + 1:]
            magnitude = (cfg.alpha * min(abs(x) for x in others)) >> 4
            negative = d ^ (sum(x < 0 for x in others) & 1)
            out.append(-magnitude if negative else magnitude)
    return out


def ref_checks(table, length):
    """(key, j, t, edge variables) in processing order from a Table."""
    n, m = table.n, table.m
    out = []
    for g, t in table.layers:
        if t >= length:
            continue
        for k, j in enumerate(table.groups[g]):
            lanes = 2 * (table.slots[g] - 1)
            edges = [t * n + c for c in table.columns[g][k][:lanes]
                     if c != 0x7FF]
            if t >= 1:
                edges.append(n * length + (t - 1) * m + j)
            edges.append(n * length + t * m + j)
            out.append(((g, t, k), j, t, edges))
    return out


def ref_decode(checks, prior, detectors, cfg):
    """Returns (state, iterations, restarts, converged, trace)."""
    fixed_priors = {}
    best = None
    total = restarts = 0
    converged = False
    trace = []
    while True:
        run_prior = list(prior)
        for v, value in fixed_priors.items():
            run_prior[v] = value
        post = list(run_prior)
        messages = {key: [0] * len(edges) for key, _, _, edges in checks}
        it = 0
        low = None
        stale = 0
        watching = cfg.osc > 0
        unsat_edges = []
        ended = "cap"
        while it < cfg.cap:
            count = 0
            changed = False
            unsat_edges = []
            before = [x < 0 for x in post]
            acc = list(run_prior)
            for key, j, t, edges in checks:
                d = int(detectors[t][j])
                values = [post[v] for v in edges]
                old = messages[key]
                ext = [_clamp(value - r, 511) for value, r in zip(values, old)]
                q = [_clamp(x, 127) for x in ext]
                hard = [value < 0 for value in values]
                if d ^ (sum(hard) & 1):
                    count += 1
                    unsat_edges += [(min(abs(value), 255), v)
                                    for value, v in zip(values, edges)]
                new = _ref_check(q, d, cfg)
                damped = [_clamp(r + (((8 - cfg.beta) * (rn - r)) >> 3), 127)
                          for r, rn in zip(old, new)]
                messages[key] = damped
                for i, v in enumerate(edges):
                    if cfg.flooding:
                        acc[v] = _clamp(acc[v] + damped[i], 511)
                    else:
                        written = _clamp(ext[i] + damped[i], 511)
                        changed |= (written < 0) != hard[i]
                        post[v] = written
            if cfg.flooding:
                post = acc
            total += 1
            it += 1
            trace.append((count, changed))
            if cfg.flooding:
                state, credit, done = before, True, count == 0
            else:
                state = [x < 0 for x in post]
                credit = not (count == 0 and changed)
                done = count == 0 and not changed
            if credit and (best is None or count < best[0]):
                best = (count, state)
            if done:
                converged = True
                ended = "converged"
                break
            if low is None or count < low:
                low, stale = count, 0
            else:
                stale += 1
            if watching and stale >= cfg.osc:
                if restarts < cfg.restarts and unsat_edges:
                    ended = "oscillation"
                    break
                watching = False
        if ended == "converged":
            break
        if restarts < cfg.restarts and unsat_edges:
            v = min(unsat_edges)[1]
            fixed_priors[v] = 511 if post[v] < 0 else -511
            restarts += 1
            continue
        break
    state = best[1] if best else [x < 0 for x in prior]
    return np.array(state), total, restarts, converged, trace


CONFIGS = [
    decoder.DecodeConfig(),
    decoder.DecodeConfig(sum_product=True),
    decoder.DecodeConfig(flooding=True),
    decoder.DecodeConfig(sum_product=True, flooding=True),
    decoder.DecodeConfig(alpha=16, beta=3, cap=8, restarts=3, osc=2),
    decoder.DecodeConfig(sum_product=True, beta=5, cap=6, restarts=2, osc=1),
    decoder.DecodeConfig(flooding=True, beta=2, cap=7, restarts=3, osc=2),
    decoder.DecodeConfig(sum_product=True, flooding=True, cap=5, restarts=4),
    decoder.DecodeConfig(alpha=8, cap=0),
    decoder.DecodeConfig(alpha=11, beta=7, cap=12, restarts=15, osc=3),
]


def _random_window(rng, n, m, length, weak=False):
    spread = 12 if weak else 80
    data = rng.integers(-spread, spread + 1, n * length)
    meas = rng.integers(0, spread + 1, m * length)
    detectors = rng.random((length, m)) < 0.3
    return np.concatenate([data, meas]), detectors


@pytest.mark.parametrize("config", CONFIGS, ids=range(len(CONFIGS)))
def test_decoder_matches_scalar_reference(small_tables, config):
    rng = np.random.default_rng(stim.SEEDS["faults"])
    agreed = 0
    for ptype in (0, 1):
        table = small_tables[ptype]
        engine = decoder.engine_table_from_compiled(table)
        for length in (1, 2, 3):
            graph = decoder.WindowGraph(engine, length)
            checks = ref_checks(table, length)
            for case in range(4):
                prior, det = _random_window(rng, table.n, table.m, length,
                                            weak=case % 2 == 1)
                got = decoder.decode(graph, prior, det.ravel(), config)
                state, its, restarts, conv, trace = ref_decode(
                    checks, prior.tolist(), det, config)
                assert got.iterations == its
                assert got.restarts == restarts
                assert got.converged == conv
                assert got.counts == [count for count, _ in trace]
                assert np.array_equal(got.state, state)
                agreed += 1
    assert agreed == 24


def test_decoder_matches_reference_on_gross(gross_tables, gross):
    rng = np.random.default_rng(stim.SEEDS["stats"])
    table = gross_tables[0]
    engine = decoder.engine_table_from_compiled(table)
    graph = decoder.WindowGraph(engine, 2)
    checks = ref_checks(table, 2)
    for config in (CONFIGS[4], CONFIGS[7]):
        e = (rng.random((2, table.n)) < 0.03).astype(np.uint8)
        f = (rng.random((2, table.m)) < 0.03).astype(np.uint8)
        det = gf2.detectors(table.h, e, f)
        prior = np.concatenate([np.where(e, -9, 14).ravel(),
                                np.where(f, 3, 14).ravel()])
        got = decoder.decode(graph, prior, det.ravel(), config)
        state, its, restarts, conv, _ = ref_decode(checks, prior.tolist(),
                                                   det, config)
        assert (got.iterations, got.restarts, got.converged) == \
            (its, restarts, conv)
        assert np.array_equal(got.state, state)


# =============================================================================
# Section 6 rules on directed cases
# =============================================================================

# The min-sum iterations run in the compiled kernel. The block code, which
# still runs sum-product, must give the same windows.
@pytest.mark.parametrize("config", [CONFIGS[0], CONFIGS[2], CONFIGS[4],
                                    CONFIGS[6], CONFIGS[9]],
                         ids=["layered", "flooding", "restarts",
                              "flooding_restarts", "osc"])
def test_kernel_matches_block_code(small_tables, config, monkeypatch):
    rng = np.random.default_rng(stim.SEEDS["faults"] + 1)
    compared = 0
    for ptype in (0, 1):
        engine = decoder.engine_table_from_compiled(small_tables[ptype])
        for length in (1, 2, 3):
            graph = decoder.WindowGraph(engine, length)
            for spread in (12, 80, 400):
                prior = rng.integers(-spread, spread + 1, graph.size)
                det = rng.random(length * graph.m) < 0.3
                results = []
                for use in (True, False):
                    monkeypatch.setattr(decoder, "USE_KERNEL", use)
                    results.append((
                        decoder.decode(graph, prior, det, config),
                        floatmodel.decode_float(graph, prior.astype(float),
                                                det, config)))
                for kernel, block in zip(*results):
                    assert kernel.counts == block.counts
                    assert kernel.decimated == block.decimated
                    assert (kernel.iterations, kernel.restarts,
                            kernel.converged, kernel.best_count) == \
                        (block.iterations, block.restarts, block.converged,
                         block.best_count)
                    assert np.array_equal(kernel.state, block.state)
                    compared += 1
    assert compared == 36


def _find_zero_count_change(small_tables, flooding=False):
    rng = np.random.default_rng(12345)
    table = small_tables[0]
    engine = decoder.engine_table_from_compiled(table)
    config = decoder.DecodeConfig(beta=0, alpha=16, cap=12)
    for length in (2, 3):
        graph = decoder.WindowGraph(engine, length)
        checks = ref_checks(table, length)
        for _ in range(3000):
            prior, det = _random_window(rng, table.n, table.m, length,
                                        weak=True)
            _, _, _, _, trace = ref_decode(checks, prior.tolist(), det, config)
            for i, (count, changed) in enumerate(trace):
                if count == 0 and changed:
                    return graph, checks, prior, det, config, i
    return None


def test_layered_zero_count_with_change_neither_converges_nor_credits(
        small_tables):
    found = _find_zero_count_change(small_tables)
    assert found is not None, "no layered iteration with count 0 and a change"
    graph, checks, prior, det, config, index = found
    got = decoder.decode(graph, prior, det.ravel(), config)
    assert got.counts[index] == 0
    assert got.iterations > index + 1 or not got.converged
    # stop right after that iteration: its state must not be committed
    capped = decoder.DecodeConfig(beta=0, alpha=16, cap=index + 1)
    short = decoder.decode(graph, prior, det.ravel(), capped)
    assert not short.converged
    assert short.best_count != 0
    state, *_ = ref_decode(checks, prior.tolist(), det, capped)
    assert np.array_equal(short.state, state)


def test_flooding_credits_state_before_iteration(small_tables):
    table = small_tables[1]
    engine = decoder.engine_table_from_compiled(table)
    graph = decoder.WindowGraph(engine, 2)
    e = np.zeros((2, table.n), np.uint8)
    e[1, 3] = 1
    f = np.zeros((2, table.m), np.uint8)
    det = gf2.detectors(table.h, e, f)
    prior = np.concatenate([np.where(e, -20, 30).ravel(),
                            np.full(2 * table.m, 30)])
    got = decoder.decode(graph, prior, det.ravel(),
                         decoder.DecodeConfig(flooding=True))
    assert got.converged and got.iterations == 1
    assert np.array_equal(got.state, prior < 0)
    layered = decoder.decode(graph, prior, det.ravel(), decoder.DecodeConfig())
    assert layered.converged and layered.iterations == 1


# One check over data variables 0 and 1 and measurement variable 2, window
# length 1, detector 1, cap 1 and one restart. Every edge is read at its prior,
# so the only check stays unsatisfied and each edge is a candidate. Ranks are
# min(|L|, 255), the lowest index wins a tie.
DECIMATION_CASES = [
    ((300, 260, 400), 0),
    ((255, 511, 256), 0),
    ((460, 270, 255), 0),
    ((300, 254, 400), 1),
    ((511, 256, 254), 2),
]


@pytest.mark.parametrize("prior, candidate", DECIMATION_CASES,
                         ids=[f"{a}_{b}_{c}" for (a, b, c), _ in
                              DECIMATION_CASES])
def test_decimation_rank_is_capped_at_255(prior, candidate):
    engine = decoder.EngineTable(n=2, m=1, groups=[[(0, 0, (0, 1))]],
                                 layers=[(0, 0)])
    graph = decoder.WindowGraph(engine, 1)
    config = decoder.DecodeConfig(cap=1, restarts=1)
    got = decoder.decode(graph, np.array(prior), np.array([True]), config)
    assert got.runs[0]["counts"] == [1]
    assert got.runs[0]["candidate"] == candidate
    # every hard decision is 0 after the first run, so the prior goes to -511
    assert got.decimated == [(candidate, -511)]

    # with one prior negative the check is satisfied and the restart converges
    expected = np.zeros(3, dtype=bool)
    expected[candidate] = True
    assert got.restarts == 1 and got.converged and got.iterations == 2
    assert np.array_equal(got.state, expected)


def test_budget_override_limits_iterations(small_tables):
    rng = np.random.default_rng(7)
    table = small_tables[0]
    graph = decoder.WindowGraph(decoder.engine_table_from_compiled(table), 3)
    config = decoder.DecodeConfig(cap=10, restarts=2)
    for _ in range(50):
        prior, det = _random_window(rng, table.n, table.m, 3)
        free = decoder.decode(graph, prior, det.ravel(), config)
        if free.iterations > 3:
            break
    limited = decoder.decode(graph, prior, det.ravel(), config, budget=3)
    assert limited.iterations == 3 and limited.budget_limited
    none = decoder.decode(graph, prior, det.ravel(), config, budget=0)
    assert none.iterations == 0 and none.budget_limited
    assert np.array_equal(none.state, prior < 0)
    assert not free.budget_limited


# The restart is made and the right side then falls during its drain, so the
# new run's first iteration is refused (section 6.6). The restart counts, the
# window is budget-limited and commits the best state of the first run.
def test_restart_with_first_iteration_refused(small_tables):
    rng = np.random.default_rng(11)
    table = small_tables[0]
    graph = decoder.WindowGraph(decoder.engine_table_from_compiled(table), 3)
    config = decoder.DecodeConfig(cap=3, restarts=1)
    single = decoder.DecodeConfig(cap=3, restarts=0)
    # a window whose second run finds a better state, which must not count
    found = None
    for _ in range(400):
        prior, det = _random_window(rng, table.n, table.m, 3)
        free = decoder.decode(graph, prior, det.ravel(), config)
        if free.restarts != 1 or free.runs[1]["iterations"] == 0:
            continue
        first = decoder.decode(graph, prior, det.ravel(), single)
        if free.best_count < first.best_count:
            found = (prior, det, free, first)
            break
    assert found is not None, "no window improved after its restart"
    prior, det, free, first = found
    assert not np.array_equal(free.state, first.state)

    def refuse_after_restart(done, restart):
        return restart or done < config.cap

    got = decoder.decode(graph, prior, det.ravel(), config, budget=refuse_after_restart)
    assert (got.iterations, got.restarts, got.converged, got.budget_limited) == \
        (config.cap, 1, False, True)
    assert [run["iterations"] for run in got.runs] == [config.cap, 0]
    assert got.decimated == free.decimated
    assert got.best_count == first.best_count
    assert np.array_equal(got.state, first.state)

    # the int form cannot make the restart without its first iteration
    counted = decoder.decode(graph, prior, det.ravel(), config, budget=config.cap)
    assert (counted.iterations, counted.restarts, counted.budget_limited) == \
        (config.cap, 0, True)


# =============================================================================
# Windows against GF(2)
# =============================================================================

def test_converged_windows_reproduce_detectors(gross_tables, gross):
    rng = np.random.default_rng(stim.SEEDS["nominal"])
    converged = 0
    for config in CONFIGS[:4]:
        for ptype in (0, 1):
            table = gross_tables[ptype]
            graph = decoder.WindowGraph(
                decoder.engine_table_from_compiled(table), 12)
            e = (rng.random((12, table.n)) < 0.004).astype(np.uint8)
            f = (rng.random((12, table.m)) < 0.004).astype(np.uint8)
            det = gf2.detectors(table.h, e, f)
            prior = np.concatenate([
                np.where(e, -8, 8).ravel() + rng.integers(-4, 5, e.size),
                np.where(f, 2, 12).ravel()])
            got = decoder.decode(graph, prior, det.ravel(), config)
            if got.converged:
                converged += 1
                corr_e = got.state[:12 * table.n].reshape(12, table.n)
                corr_f = got.state[12 * table.n:].reshape(12, table.m)
                assert gf2.reproduces_detectors(table.h, 12, corr_e, corr_f,
                                                det)
    assert converged >= 6


def test_block_windows_reproduce_detectors(toric, small_tables):
    model, stimulus = run_small(toric, small_tables, rounds=14,
                                sigma_x=0.25, sigma_z=0.25)
    checked = 0
    for ptype in (0, 1):
        h = small_tables[ptype].h
        cq = image.noise_codes(stimulus.sigma[ptype])
        ancilla = fixed.llr_int(fixed.wrap13(stimulus.truth[ptype]["code"]),
                                cq[None, :])[:, toric.n:]
        syndrome = (ancilla < 0).astype(np.uint8)
        consistent = True
        for view in model.windows:
            part = view.types[ptype]
            last = view.first + view.commit - 1
            if not part["result"].converged:
                consistent = False
                continue
            # the decoder's detectors include the carry-in at t = 0
            assert gf2.reproduces_detectors(h, view.length, part["e"],
                                            part["f"], part["detectors"])
            checked += 1
            if consistent:
                frame_syndrome = (h.astype(int) @ part["frame"]) & 1
                assert np.array_equal(frame_syndrome ^ part["boundary"],
                                      syndrome[last])
    assert checked >= 10


# =============================================================================
# Noiseless streams and the carry-in
# =============================================================================

def test_boundary_flip_is_carried_into_next_window(toric, small_tables):
    txns, cycle = setup(toric, small_tables, SMALL)
    cycle += 10
    n = toric.n
    for tag in range(5):
        values = [0] * (n + 4)
        if tag == 0:
            values[n] = 2253
        beats, _ = zero_round_beats(n, 4, 4, tag, cycle, codes_x=values,
                                    codes_z=[0] * (n + 4))
        txns += beats
        cycle += PERIOD
    txns.append(bx.RegWrite(cycle, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN))
    model = bx.BlockModel(SMALL).run(txns).finish(cycle + 10)
    first, second = model.windows[0].types[0], model.windows[1].types[0]
    assert first["detectors"][:, 0].tolist() == [True, True, False]
    assert first["result"].converged
    assert first["boundary"].tolist() == [1, 0, 0, 0]
    assert second["carry_in"].tolist() == [1, 0, 0, 0]
    assert not second["detectors"].any()
    assert all(not v.types[p]["net"].any() for v in model.windows
               for p in (0, 1))
    assert model.records[0][2 + 2] == 1

@pytest.mark.parametrize("which", ["small", "gross"])
def test_noiseless_stream_commits_nothing(which, toric, small_tables, gross,
                                          gross_tables):
    code, tables, params = (toric, small_tables, SMALL) if which == "small" \
        else (gross, gross_tables, FULL)
    txns, cycle = setup(code, tables, params)
    rounds = 8 if which == "small" else 14
    cycle += 10
    for tag in range(rounds):
        beats, _ = zero_round_beats(code.n, code.m(0), code.m(1), tag, cycle)
        txns += beats
        cycle += PERIOD
    txns.append(bx.RegWrite(cycle, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN))
    model = bx.BlockModel(params).run(txns).finish(cycle + 10)
    w, c = tables[0].w, tables[0].c
    plan = floatmodel.window_plan(rounds, w, c)
    assert len(model.records) == len(plan)
    nx, mx, mz = -(-code.n // 64), -(-code.m(0) // 64), -(-code.m(1) // 64)
    for number, (record, (first, length, commit)) in enumerate(
            zip(model.records, plan)):
        assert len(record) == 2 + 2 * nx + mx + mz + 4
        assert record[0] == (number | (first << 32) | (commit << 48)
                             | (length << 52)
                             | (int(number == len(plan) - 1) << 56))
        assert record[1] == 1 | (1 << 8) | (1 << 28) | (1 << 29)
        assert all(word == 0 for word in record[2:])
    assert quiet(model) == {}
    assert model.counter_values["UNCONVERGED"] == 0


# =============================================================================
# Front end, directed cases
# =============================================================================

def test_nominal_stream_counts_and_windows(toric, small_tables):
    model, _ = run_small(toric, small_tables, rounds=10)
    assert quiet(model) == {}
    assert model.rounds_entered == 10
    assert sorted(committed_rounds(model)) == list(range(10))
    assert [v.final for v in model.windows] == [False] * 8 + [True]
    assert model.status()["drain_pending"] is False
    assert model.irq_status >> bx.IRQ_DRAIN & 1


def test_missing_round(toric, small_tables):
    model, _ = run_small(toric, small_tables,
                         faults=[stim.Fault("missing", 4)])
    assert quiet(model, "MISSING") == {}
    assert counts(model, "MISSING") == {"MISSING": 1}
    assert model.rounds_entered == 10
    erased = {v.first: v.erased for v in model.windows}
    assert erased == {0: 0, 1: 0, 2: 1, 3: 1, 4: 1, 5: 0, 6: 0, 7: 0, 8: 0}
    assert sorted(committed_rounds(model)) == list(range(10))
    assert model.windows[4].tags == [4, 5, 6]
    assert (model.records[4][1] >> 24) & 0xF == 1


def test_repeated_round_is_late(toric, small_tables):
    model, _ = run_small(toric, small_tables,
                         faults=[stim.Fault("repeated", 3)])
    assert quiet(model, "LATE") == {}
    assert counts(model, "LATE") == {"LATE": 4}
    assert model.rounds_entered == 10


def test_out_of_order_and_late_rounds(toric, small_tables):
    model, _ = run_small(toric, small_tables,
                         faults=[stim.Fault("out_of_order", 3)])
    assert quiet(model, "LATE", "MISSING") == {}
    assert counts(model, "LATE", "MISSING") == {"LATE": 4, "MISSING": 1}
    late, _ = run_small(toric, small_tables,
                        faults=[stim.Fault("late", 3, lag=2)])
    assert counts(late, "LATE", "MISSING") == {"LATE": 4, "MISSING": 1}
    assert late.rounds_entered == 10


# A corrupted second beat also ends the hold of the round's first beat, and
# a mid-round corrupted tag equal to the next tag must not survive to it.
@pytest.mark.parametrize("beat,bit,lost", [(0, 9, [0]), (1, 9, [0, 1]),
                                           (2, 0, [2]), (3, 9, [3])])
def test_single_corrupt_tag_costs_no_round(toric, small_tables, beat, bit,
                                           lost):
    model, stimulus = run_small(toric, small_tables,
                                faults=[stim.Fault("corrupt_tag", 2,
                                                   beat=beat, bit=bit)])
    assert quiet(model, "CORRUPT_TAG") == {}
    assert counts(model, "CORRUPT_TAG") == {"CORRUPT_TAG": len(lost)}
    assert model.rounds_entered == 10
    assert [v.tags[0] for v in model.windows] == list(range(9))
    n = toric.n
    for number in range(4):
        ptype, index = (0, 8 * number) if number < 2 \
            else (1, 8 * (number - 2))
        part = model.windows[0].types[ptype]
        m = toric.m(ptype)
        values = []
        for s in range(index, min(index + 8, n + m)):
            values.append(part["prior"][2 * n + s] if s < n
                          else part["prior"][3 * n + 2 * m + (s - n)])
        assert (not any(values)) == (number in lost)


def test_counter_restart_resyncs_after_confirm(toric, small_tables):
    model, _ = run_small(toric, small_tables, rounds=30,
                         faults=[stim.Fault("tag_restart", 20)])
    assert quiet(model, "CORRUPT_TAG", "RESYNC", "MISSING") == {}
    assert counts(model, "CORRUPT_TAG", "RESYNC", "MISSING") == \
        {"CORRUPT_TAG": 8, "RESYNC": 1, "MISSING": 2}
    assert model.rounds_entered == 30
    tags = [v.tags[0] for v in model.windows]
    assert tags[17:23] == [17, 18, 19, 0, 1, 2]


def test_late_beat_drops_held_beat(toric, small_tables):
    txns, cycle = setup(toric, small_tables, SMALL)
    cycle += 10
    n = toric.n
    for tag in range(4):
        beats, _ = zero_round_beats(n, 4, 4, tag, cycle)
        if tag == 3:
            late = bx.StreamBeat(beats[0].cycle + 1, 0, bx.tuser_of(1, 1, 0))
            for beat in beats[1:]:
                beat.cycle += 1
            beats.insert(1, late)
        txns += beats
        cycle += PERIOD
    txns.append(bx.RegWrite(cycle, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN))
    model = bx.BlockModel(SMALL).run(txns).finish(cycle + 10)
    assert quiet(model, "LATE", "CORRUPT_TAG") == {}
    assert counts(model, "LATE", "CORRUPT_TAG") == {"LATE": 1,
                                                    "CORRUPT_TAG": 1}
    prior = model.windows[1].types[0]["prior"]
    assert not prior[2 * n:3 * n].any() and prior[n:2 * n].all()


def test_rapid_tags_open_no_round(toric, small_tables):
    model, _ = run_small(toric, small_tables,
                         faults=[stim.Fault("tag_rapid", 5)])
    assert quiet(model, "CORRUPT_TAG", "MISSING") == {}
    assert counts(model, "CORRUPT_TAG", "MISSING") == \
        {"CORRUPT_TAG": 4, "MISSING": 1}
    assert model.rounds_entered == 10


def test_partial_round_erases_missing_beats(toric, small_tables):
    model, _ = run_small(toric, small_tables,
                         faults=[stim.Fault("partial", 2, beat=1, count=2)])
    assert quiet(model) == {}
    x, z = model.windows[0].types
    n = toric.n
    assert all(x["prior"][3 * n + 2 * 4 + j] == 0 for j in range(4))
    assert all(z["prior"][2 * n + q] == 0 for q in range(8))
    assert x["prior"][2 * n:3 * n].any()


def test_all_clipped_round(toric, small_tables):
    model, _ = run_small(toric, small_tables,
                         faults=[stim.Fault("all_clipped", 2)])
    assert quiet(model, "CLIPPED") == {}
    assert counts(model, "CLIPPED") == {"CLIPPED": 24}
    for part in model.windows[0].types:
        n = toric.n
        m = len(part["carry_in"])
        assert not part["prior"][2 * n:3 * n].any()
        assert not part["prior"][3 * n + 2 * m:3 * n + 3 * m].any()


def test_leak_flags_are_counted_and_erased(toric, small_tables):
    model, stimulus = run_small(toric, small_tables, rounds=6,
                                leak_rate=0.2, clip_rate=0.1)
    truth = stimulus.truth
    clipped = sum(int(truth[p]["clip"].sum()) for p in (0, 1))
    leaked = sum(int(truth[p]["leak"].sum()) for p in (0, 1))
    assert counts(model, "CLIPPED", "LEAK") == {"CLIPPED": clipped,
                                                "LEAK": leaked}
    part = model.windows[0].types[0]
    flags = truth[0]["clip"][:3, :toric.n] | truth[0]["leak"][:3, :toric.n]
    assert np.all(part["prior"][:3 * toric.n][flags.ravel()] == 0)


def test_duplicate_and_malformed_beats(toric, small_tables):
    model, _ = run_small(toric, small_tables, faults=[
        stim.Fault("dup_beat", 2, beat=1),
        stim.Fault("malformed_type", 3, beat=0, value=3),
        stim.Fault("malformed_align", 4, beat=0),
        stim.Fault("malformed_range", 5, beat=2)])
    assert quiet(model, "DUP_BEAT", "MALFORMED") == {}
    assert counts(model, "DUP_BEAT", "MALFORMED") == {"DUP_BEAT": 1,
                                                      "MALFORMED": 3}
    assert model.rounds_entered == 10


# The copy of round 3 starts 9 cycles after its last accepted beat, and a
# dropped duplicate does not restart the idle count.
@pytest.mark.parametrize("idle,dup,late", [(256, 3, 0), (10, 2, 1),
                                           (9, 1, 2), (8, 0, 3)])
def test_idle_timeout_closes_round(toric, small_tables, idle, dup, late):
    faults = [stim.Fault("partial", 3, beat=3), stim.Fault("repeated", 3)]
    ingest = 8 | (3 << 4) | (idle << 8)
    model, stimulus = run_small(toric, small_tables, tlast=False,
                                faults=faults,
                                regs=[(bx.REG_CFG_INGEST, ingest)])
    sent = [b.cycle for b, o in zip(stimulus.beats, stimulus.origin)
            if o["round"] == 3]
    assert sent[3] - sent[2] == 9
    assert counts(model, "DUP_BEAT", "LATE") == {"DUP_BEAT": dup,
                                                 "LATE": late}
    assert len(model.records) == 9


def test_token_bucket_limits_round_creation(toric, small_tables):
    rate = 1000 | (1 << 16)
    txns, cycle = setup(toric, small_tables, SMALL,
                        regs=[(bx.REG_CFG_RATE, rate)])
    start = cycle - 2
    plan = [(0, start + 10), (1, start + 100), (1, start + 995),
            (1, start + 999)]
    for tag, at in plan:
        beats, _ = zero_round_beats(toric.n, 4, 4, tag, at)
        for beat in beats:
            beat.tlast = 0
        txns += beats
    model = bx.BlockModel(SMALL).run(txns).finish(start + 1100)
    assert model.stream.start == start
    # tag 1 at +100 and +995..998 finds no token, the one of +1000 opens it
    # with the beats of +999 and +1000
    assert counts(model, "CORRUPT_TAG", "DUP_BEAT") == {"CORRUPT_TAG": 8,
                                                        "DUP_BEAT": 0}
    assert model.rounds_entered == 2


# =============================================================================
# Round-tag corner cases
# =============================================================================

# A lone beat of the round before the first one is held and then replaced by
# the first beat of the first round, so no round of its tag is opened.
@pytest.mark.parametrize("stray", [0, 3])
def test_first_round_opens_on_confirmed_tag(toric, small_tables, stray):
    txns, cycle = setup(toric, small_tables, SMALL)
    stimulus = stim.generate(toric, 7, stim.SEEDS["small"], tag_start=99,
                             start_cycle=cycle + 16)
    beats = beats_of(stimulus)
    first = [o["round"] for o in stimulus.origin].index(1)
    lone = beats[stray]
    lone.cycle = beats[first].cycle - 1
    txns += [lone] + beats[first:]
    model = run_transactions(txns, beats[-1].cycle + 600)
    assert quiet(model, "CORRUPT_TAG") == {}
    assert counts(model, "CORRUPT_TAG") == {"CORRUPT_TAG": 1}
    assert [r.tag for r in model.stream.rounds] == list(range(100, 106))
    assert model.windows[0].tags == [100, 101, 102]
    check_rounds(model, stimulus, list(range(1, 7)))


# The last beat of round r carries tag r + 1. Rounds are 64 cycles apart, so
# it is still held when the first beat of round r + 1 confirms that tag, and
# it is then dropped for its position.
@pytest.mark.parametrize("number", [2, 4])
def test_corrupt_last_beat_stays_out_of_next_round(toric, small_tables,
                                                   number):
    model, stimulus = run_small(
        toric, small_tables, round_period=64,
        faults=[stim.Fault("corrupt_tag", number, beat=3, bit=0)],
        regs=[(bx.REG_CFG_RATE, 32 | (8 << 16))])
    assert stimulus.injected[0]["tag"] == number + 1
    assert quiet(model, "CORRUPT_TAG") == {}
    assert counts(model, "CORRUPT_TAG") == {"CORRUPT_TAG": 1}
    assert [r.tag for r in model.stream.rounds] == list(range(10))
    check_rounds(model, stimulus, list(range(10)), lost=[(number, 1, 8)])


def test_tag_restart_keeps_time_base(toric, small_tables):
    model, stimulus = run_small(toric, small_tables, rounds=12,
                                tag_start=20000,
                                faults=[stim.Fault("tag_restart", 5)])
    assert stimulus.tags[4:8] == [20004, 0, 1, 2]
    assert quiet(model, "CORRUPT_TAG", "MISSING", "RESYNC") == {}
    assert counts(model, "CORRUPT_TAG", "MISSING", "RESYNC") == \
        {"CORRUPT_TAG": 8, "MISSING": 2, "RESYNC": 1}
    assert [r.tag for r in model.stream.rounds] == stimulus.tags
    check_rounds(model, stimulus, [0, 1, 2, 3, 4, None, None, 7, 8, 9, 10,
                                   11])
    assert sorted(committed_rounds(model)) == list(range(12))
    for view, record in zip(model.windows, model.records):
        span = set(range(view.first, view.first + view.length))
        assert (record[0] >> 32) & 0xFFFF == stimulus.tags[view.first]
        assert (record[1] >> 24) & 0xF == len(span & {5, 6})


# The successor of the candidate lies GAP behind the current tag, where it
# would count as late, and completes the resynchronization instead.
def test_candidate_successor_is_not_late(toric, small_tables):
    ingest = 8 | (3 << 4) | (256 << 8)
    model, stimulus = run_small(
        toric, small_tables, rounds=12, tag_start=4995,
        faults=[stim.Fault("tag_jump", 6, value=(4990 - 5001) & 0xFFFF)],
        regs=[(bx.REG_CFG_INGEST, ingest)])
    assert stimulus.tags[5:9] == [5000, 4990, 4991, 4992]
    assert quiet(model, "CORRUPT_TAG", "MISSING", "RESYNC") == {}
    assert counts(model, "CORRUPT_TAG", "MISSING", "RESYNC") == \
        {"CORRUPT_TAG": 8, "MISSING": 2, "RESYNC": 1}
    assert [r.tag for r in model.stream.rounds] == stimulus.tags
    check_rounds(model, stimulus, [0, 1, 2, 3, 4, 5, None, None, 8, 9, 10,
                                   11])


# BURST 4 with INTERVAL 0 leaves two tokens when round 102 reaches CONFIRM.
# Only its first two beats are sent, so the resynchronization at round 103
# needs the candidate that round 102 left behind. It fills all three
# candidate rounds before it, so round 103 keeps its place in the stream.
def test_resync_waits_for_confirm_tokens(toric, small_tables):
    txns, cycle = setup(toric, small_tables, SMALL,
                        regs=[(bx.REG_CFG_RATE, 4 << 16)])
    cycle += 10
    tags = [0, 1, 100, 101, 102, 103, 104]
    for tag in tags:
        beats, _ = zero_round_beats(toric.n, 4, 4, tag, cycle)
        txns += beats[:2] if tag == 102 else beats
        if tag == 102:
            txns.append(bx.RegWrite(cycle + 100, bx.REG_CFG_RATE,
                                    1 | (4 << 16)))
        cycle += PERIOD
    model = run_transactions(txns, cycle)
    assert quiet(model, "CORRUPT_TAG", "MISSING", "RESYNC") == {}
    assert counts(model, "CORRUPT_TAG", "MISSING", "RESYNC") == \
        {"CORRUPT_TAG": 10, "MISSING": 3, "RESYNC": 1}
    rounds = model.stream.rounds
    assert [r.tag for r in rounds] == [0, 1, 100, 101, 102, 103, 104]
    assert [r.erased for r in rounds] == [False, False, True, True, True,
                                          False, False]

# IDLE 20. A held beat times out before the first round and with no round
# open, and a newly held beat keeps the open round from timing out.
def test_idle_timeout_and_held_beats(toric, small_tables):
    ingest = 8 | (3 << 4) | (20 << 8)
    txns, cycle = setup(toric, small_tables, SMALL,
                        regs=[(bx.REG_CFG_INGEST, ingest)])
    n = toric.n
    lone = cycle + 10
    txns.append(bx.StreamBeat(lone, 0, bx.tuser_of(7, 0, 0)))
    first, after = zero_round_beats(n, 4, 4, 0, lone + 30)
    txns += first
    far = after + 10
    txns.append(bx.StreamBeat(far, 0, bx.tuser_of(100, 0, 0)))
    second, _ = zero_round_beats(n, 4, 4, 1, far + 60)
    held = second[1].cycle + 19
    txns.append(bx.StreamBeat(held, 0, bx.tuser_of(200, 0, 0)))
    second[2].cycle = held + 20
    second[3].cycle = held + 21
    txns += second
    model = run_transactions(txns, held + 600)
    assert quiet(model, "CORRUPT_TAG") == {}
    dropped = [c for c, name, _ in model.events if name == "CORRUPT_TAG"]
    assert dropped == [lone + 20, far + 20, held + 20]
    assert [r.tag for r in model.stream.rounds] == [0, 1]
    assert len(model.stream.rounds[1].accepted) == 4


def test_token_count_runs_while_bucket_is_full(toric, small_tables):
    rate = 1000 | (1 << 16)
    txns, cycle = setup(toric, small_tables, SMALL,
                        regs=[(bx.REG_CFG_RATE, rate)])
    start = cycle - 2
    for tag, at in ((0, 1500), (1, 1997), (2, 50000)):
        beats, _ = zero_round_beats(toric.n, 4, 4, tag, start + at)
        txns += beats
    txns.append(bx.RegWrite(start + 2100, bx.REG_CFG_RATE, 1 << 16))
    model = run_transactions(txns, start + 60000)
    assert model.stream.start == start
    # the token of +1000 is lost to the full bucket, the one of +2000 opens
    # round 1 with its beats of +1999 and +2000, and INTERVAL 0 adds none
    assert quiet(model, "CORRUPT_TAG") == {}
    assert counts(model, "CORRUPT_TAG") == {"CORRUPT_TAG": 6}
    assert [r.tag for r in model.stream.rounds] == [0, 1]
    assert model.stream.rounds[1].accepted == {(1, 0), (1, 8)}


# The first drain comes with the held first beat of round 3, the second after
# round 500 has set the candidate.
def test_drain_keeps_held_beat_and_candidate(toric, small_tables):
    txns, cycle = setup(toric, small_tables, SMALL)
    cycle += 10
    tags = [0, 1, 2, 3, 4, 500, 501, 502, 503, 504]
    for tag in tags:
        beats, _ = zero_round_beats(toric.n, 4, 4, tag, cycle)
        txns += beats
        if tag in (3, 500):
            at = beats[0].cycle if tag == 3 else beats[-1].cycle
            txns.append(bx.RegWrite(at, bx.REG_CTRL,
                                    CTRL_ENABLE | CTRL_DRAIN))
        cycle += PERIOD
    model = run_transactions(txns, cycle)
    assert quiet(model, "CORRUPT_TAG", "MISSING", "RESYNC") == {}
    assert counts(model, "CORRUPT_TAG", "MISSING", "RESYNC") == \
        {"CORRUPT_TAG": 8, "MISSING": 2, "RESYNC": 1}
    rounds = model.stream.rounds
    assert [r.tag for r in rounds] == tags
    assert [r.erased for r in rounds] == [False] * 5 + [True] * 2 \
        + [False] * 3
    assert len(rounds[3].accepted) == 4
    assert [(v.first, v.length) for v in model.windows if v.final] == \
        [(1, 2), (3, 2), (8, 2)]
    assert sorted(committed_rounds(model)) == list(range(10))


def test_drain_and_erased_count_include_overflowed_rounds(toric,
                                                          small_tables):
    model, _ = run_small(toric, small_tables, rounds=8,
                         faults=[stim.Fault("missing", 3)],
                         model_options={"overflow":
                                        lambda stream, number: number >= 6})
    assert quiet(model, "MISSING", "OVERFLOW") == {}
    assert counts(model, "MISSING", "OVERFLOW") == {"MISSING": 1,
                                                    "OVERFLOW": 2}
    assert sorted(committed_rounds(model)) == list(range(8))
    final = model.windows[-1]
    assert final.final and final.first + final.length == 8
    for view, record in zip(model.windows, model.records):
        span = set(range(view.first, view.first + view.length))
        assert (record[1] >> 24) & 0xF == len(span & {3, 6, 7})


def test_flush_drops_beats_and_abandons_window(toric, small_tables):
    txns, cycle = setup(toric, small_tables, SMALL)
    first = stim.generate(toric, 6, stim.SEEDS["small"], start_cycle=cycle + 8)
    txns += beats_of(first)
    close5 = first.beats[-1].cycle
    txns.append(bx.RegWrite(close5 + 100, bx.REG_CTRL,
                            CTRL_ENABLE | CTRL_FLUSH))
    during = stim.generate(toric, 2, stim.SEEDS["small"], tag_start=6,
                           start_cycle=close5 + 200)
    txns += beats_of(during)
    release = during.beats[-1].cycle + 10
    txns.append(bx.RegWrite(release, bx.REG_CTRL, CTRL_ENABLE))
    after = stim.generate(toric, 5, stim.SEEDS["small"], tag_start=8,
                          start_cycle=release + 10)
    txns += beats_of(after)
    model = bx.BlockModel(SMALL, window_cycles=1000).run(txns)
    model.finish(after.beats[-1].cycle + 5000)
    assert counts(model, "FLUSHED") == {"FLUSHED": 8}
    numbers = [(v.stream, v.number) for v in model.windows]
    assert numbers == [(0, 0), (0, 1), (1, 0), (1, 1), (1, 2)]
    assert [r[0] & 0xFFFFFFFF for r in model.records] == [0, 1, 0, 1, 2]
    assert model.windows[2].tags == [8, 9, 10]


def test_drain_with_backlog_commits_every_round_once():
    code = codes.toric8()
    tables = compiler.compile_pair(code, w=12, c=1, params=FULL)
    for cycles in (0, 3000):
        txns, cycle = setup(code, tables, FULL)
        stimulus = stim.generate(code, 30, stim.SEEDS["small"],
                                 start_cycle=cycle + 8)
        txns += beats_of(stimulus)
        end = stimulus.beats[-1].cycle
        txns.append(bx.RegWrite(end + 5, bx.REG_CTRL,
                                CTRL_ENABLE | CTRL_DRAIN))
        model = bx.BlockModel(FULL, window_cycles=cycles).run(txns)
        model.finish(end + 200000)
        assert sorted(committed_rounds(model)) == list(range(30))
        finals = [v for v in model.windows if v.final]
        assert len(finals) == 1 and model.windows[-1].final
        assert finals[0].length <= 12 and finals[0].commit == finals[0].length
        assert all(v.length == 12 and v.commit == 1
                   for v in model.windows[:-1])
        if cycles:
            assert finals[0].length == 12
        else:
            assert finals[0].length == 11
        assert not model.drain_pending


def test_drain_request_rules(toric, small_tables):
    txns, cycle = setup(toric, small_tables, SMALL)
    txns.insert(0, bx.RegWrite(0, bx.REG_CTRL, CTRL_DRAIN))
    stimulus = stim.generate(toric, 4, stim.SEEDS["small"],
                             start_cycle=cycle + 8)
    txns += beats_of(stimulus)
    end = stimulus.beats[-1].cycle
    txns.append(bx.RegWrite(end + 5, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN))
    txns.append(bx.RegWrite(end + 6, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN))
    model = bx.BlockModel(SMALL).run(txns).finish(end + 100)
    assert [v.final for v in model.windows] == [False, False, True]
    assert [v.length for v in model.windows] == [3, 3, 2]
    assert model.windows[-1].first == 2


# =============================================================================
# Tables, CRC and swap
# =============================================================================

def _crc_here(beats):
    crc = 0
    for address, data, strobe in beats:
        record = bytearray(address.to_bytes(4, "little"))
        for byte in range(8):
            record.append((data >> (8 * byte)) & 0xFF
                          if (strobe >> byte) & 1 else 0)
        crc = zlib.crc32(bytes(record), crc)
    return crc


def test_crc_value_and_table_responses():
    model = bx.BlockModel(SMALL)
    okay = [(0x00008, 0x0123456789ABCDEF, 0xFF),
            (0x00010, 0xFFFFFFFFFFFFFFFF, 0x0F),
            (0x28000, 0x000000000000FFFF, 0x03)]
    txns = [bx.TableWrite(i, address, [(data, strobe)])
            for i, (address, data, strobe) in enumerate(okay)]
    txns.append(bx.TableWrite(5, 0x80000, [(1, 0xFF)]))
    txns.append(bx.TableWrite(6, 0x38000, [(1, 0xFF)]))
    txns.append(bx.TableWrite(7, 0x10000 | (4095 << 3), [(1, 0xFF)]))
    txns.append(bx.TableWrite(8, 0x00000, [(1, 0xFF), (2, 0xFF)], burst=2))
    txns.append(bx.TableWrite(9, 0x00000, [(1, 0xFF)], size=2))
    txns.append(bx.TableWrite(10, 0x00000, [(5, 0xFF), (6, 0xFF)] * 2))
    txns.append(bx.RegRead(20, bx.REG_CRC_VALUE))
    model.run(txns)
    responses = [entry[2] for entry in model.table_responses]
    assert responses == [bx.OKAY, bx.OKAY, bx.OKAY, bx.SLVERR, bx.DECERR,
                         bx.DECERR, bx.SLVERR, bx.SLVERR, bx.OKAY]
    assert counts(model, "TABLE_WRITE", "CLAMPED") == \
        {"TABLE_WRITE": 6, "CLAMPED": 1}
    later = [(0x0, 5, 0xFF), (0x8, 6, 0xFF), (0x10, 5, 0xFF), (0x18, 6, 0xFF)]
    want = _crc_here(okay + later)
    assert model.reads[-1][2:] == (want, bx.OKAY)
    assert want == image.crc_of(okay + later)
    noise = model.copies[1 - model.active][(0, bx.TAB_NOISE)][0]
    assert noise & 0xFFFF == fixed.NOISE_C_MAX


def shifted(txns, offset):
    return [type(t)(**{**t.__dict__, "cycle": t.cycle + offset})
            for t in txns]


def _swap_case(code, tables, params, regs=(), flush=False, crc_offset=0,
               sigma=0.3):
    sx, sz = sigma_pair(code, sigma)
    writes = image.build_image(tables[0], tables[1], sx, sz, params)
    registers = image.register_values(tables[0], tables[1],
                                      crc=image.crc_of(writes) ^ crc_offset)
    txns, cycle = bx.image_transactions(writes, list(registers) + list(regs))
    txns.append(bx.RegWrite(cycle, bx.REG_CTRL,
                            CTRL_SWAP | (CTRL_FLUSH if flush else 0)))
    return txns, cycle + 2


def test_swap_refusal_reasons(toric, small_tables):
    model = bx.BlockModel(SMALL)
    txns, cycle = _swap_case(toric, small_tables, SMALL, crc_offset=1)
    model.run(txns)
    assert model.status_word() & 0x3F == (1 << 2) | (1 << 3)
    assert counts(model, "CRC", "SWAP_REFUSE") == {"CRC": 1, "SWAP_REFUSE": 1}
    assert not model.tables_valid and model.crc == 0

    model = bx.BlockModel(SMALL)
    txns, _ = _swap_case(toric, small_tables, SMALL,
                         regs=[(bx.REG_CFG_WINDOW, 1 | (1 << 8))])
    model.run(txns)
    assert (model.refusal, model.swap_refused) == (2, True)
    assert counts(model, "CRC", "SWAP_REFUSE") == {"CRC": 0, "SWAP_REFUSE": 1}

    model = bx.BlockModel(SMALL)
    txns, _ = _swap_case(toric, small_tables, SMALL,
                         regs=[(bx.REG_CFG_WINDOW, 3 | (3 << 8))])
    model.run(txns)
    assert model.refusal == 2

    model = bx.BlockModel(SMALL)
    txns, _ = _swap_case(toric, small_tables, SMALL, crc_offset=4,
                         regs=[(bx.REG_CFG_WINDOW, 1 | (1 << 8))])
    model.run(txns)
    assert model.refusal == 1

    model = bx.BlockModel(SMALL)
    bad_group = [(bx.REG_CODE_X, (4 & 0x3FF) | (5 << 16) | (2 << 24))]
    txns, _ = _swap_case(toric, small_tables, SMALL, regs=bad_group)
    model.run(txns)
    assert model.refusal == 2


def test_geometry_change_needs_flush(toric, small_tables):
    txns, cycle = setup(toric, small_tables, SMALL)
    model = bx.BlockModel(SMALL).run(txns)
    assert model.tables_valid and model.refusal == 0
    changed = [(bx.REG_CODE_N, 7)]
    more, cycle = _swap_case(toric, small_tables, SMALL, regs=changed)
    more = shifted(more, 100)
    model.run(more)
    assert model.refusal == 3 and model.config.n == 8
    assert counts(model, "SWAP_REFUSE") == {"SWAP_REFUSE": 1}
    final, _ = _swap_case(toric, small_tables, SMALL, regs=[], flush=True)
    final = shifted(final, 20000)
    model.run(final)
    assert model.tables_valid and not model.swap_refused


def test_staged_registers_latch_at_swap(toric, small_tables):
    txns, cycle = setup(toric, small_tables, SMALL)
    txns.append(bx.RegWrite(cycle, bx.REG_CFG_ITER, 1))
    txns.append(bx.RegRead(cycle + 1, bx.REG_CFG_ITER))
    stimulus = stim.generate(toric, 12, stim.SEEDS["small"],
                             start_cycle=cycle + 8, sigma_x=0.33,
                             sigma_z=0.33)
    txns += beats_of(stimulus)
    model = bx.BlockModel(SMALL).run(txns).finish(stimulus.beats[-1].cycle)
    assert model.reads[-1][2] == 1
    assert model.config.decode.cap == 24
    assert max(v.types[p]["result"].iterations for v in model.windows
               for p in (0, 1)) > 1


def test_swap_mid_round_keeps_old_noise_copy(toric, small_tables):
    txns, cycle = setup(toric, small_tables, SMALL)
    again, length = _swap_case(toric, small_tables, SMALL, sigma=0.2)
    txns += shifted(again[:-1], cycle)
    cycle += length
    stimulus = stim.generate(toric, 2, stim.SEEDS["small"],
                             start_cycle=cycle + 8)
    beats = beats_of(stimulus)
    txns += beats
    mid = beats[1].cycle
    txns.append(bx.RegWrite(mid, bx.REG_CTRL, CTRL_ENABLE | CTRL_SWAP))
    txns.append(bx.TableWrite(mid + 1, 0x08, [(1, 0xFF)]))
    txns.append(bx.RegRead(mid + 1, bx.REG_STATUS))
    txns.append(bx.TableWrite(beats[-1].cycle + 1, 0x08, [(1, 0xFF)]))
    txns.append(bx.RegWrite(beats[-1].cycle + 2, bx.REG_CTRL,
                            CTRL_ENABLE | CTRL_DRAIN))
    model = bx.BlockModel(SMALL).run(txns).finish(beats[-1].cycle + 10)
    assert [r[2] for r in model.table_responses[-2:]] == [bx.SLVERR, bx.OKAY]
    status = model.reads[-1][2]
    assert status & 0b11 == 0b11 and (status >> 21) & 1
    assert (model.irq_status >> bx.IRQ_SWAP_DONE) & 1
    assert model.status()["swap_pending"] is False

    # round 0 keeps the noise of sigma 0.3, round 1 reads that of sigma 0.2
    view = model.windows[0]
    assert view.final and view.length == 2
    n = toric.n
    data = stimulus.truth[0]["code"][:, :n]
    for t, sigma in ((0, 0.3), (1, 0.2)):
        cq = image.noise_codes(np.full(n, sigma))
        want = fixed.llr_int(fixed.wrap13(data[t]), cq)
        assert np.array_equal(view.types[0]["prior"][t * n:(t + 1) * n], want)
    old = fixed.llr_int(fixed.wrap13(data[1]),
                        image.noise_codes(np.full(n, 0.3)))
    assert not np.array_equal(old, view.types[0]["prior"][n:2 * n])


# =============================================================================
# Registers
# =============================================================================

def test_register_reset_values_and_responses():
    model = bx.BlockModel(SMALL)
    reads = [bx.RegRead(0, a) for a in (0x000, 0x004, 0x030, 0x034, 0x038,
                                        0x03C, 0x040, 0x044, 0x048, 0x05C,
                                        0x13C)]
    writes = [bx.RegWrite(1, 0x000, 5), bx.RegWrite(2, 0x200, 5),
              bx.RegWrite(3, 0x044, 0xFFFFFFFF, strobe=0x1),
              bx.RegRead(3, 0x044), bx.RegRead(4, 0x044),
              bx.StreamBeat(5, 0, 0), bx.RegWrite(5, 0x100 + 4 * 14, 0),
              bx.StreamBeat(6, 0, 0)]
    model.run(reads + writes)
    values = [entry[2:] for entry in model.reads]
    assert values[:11] == [
        (0x544F4C42, 0), (0x00010000, 0), (12 << 4, 0), (24, 0), (4608, 0),
        (144 | (160 << 16), 0), (144 | (256 << 16), 0),
        (8 | (3 << 4) | (256 << 8), 0), (384 | (8 << 16), 0), (0, 3), (0, 3)]
    assert values[11] == (8 | (3 << 4) | (256 << 8), 0)
    assert values[12] == (0xFF | (256 << 8), 0)
    assert [r[2] for r in model.reg_responses[:2]] == [bx.OKAY, bx.DECERR]
    assert model.counter_values["FLUSHED"] == 2
    clear = bx.BlockModel(SMALL).run([bx.StreamBeat(5, 0, 0),
                                      bx.RegWrite(5, 0x100 + 4 * 14, 0),
                                      bx.RegWrite(5, 0x010, 1 << 14)])
    assert clear.counter_values["FLUSHED"] == 1
    assert (clear.irq_status >> 14) & 1


def test_testbench_helpers(tmp_path, toric, small_tables):
    stimulus = stim.generate(toric, 2, stim.SEEDS["small"])
    beats = bx.stream_transactions(stimulus.beats)
    assert [(b.cycle, b.tdata, b.tuser, b.tlast) for b in beats] == \
        [tuple(b) for b in stimulus.beats]
    assert bx.tuser_of(0x1234, 1, 16, clip=0x81, leak=0x02) == \
        stim.make_tuser(0x1234, 1, 16, 0x81, 0x02)
    assert bx.compare_mask(bx.REG_STATUS) == 0x0020007F
    assert bx.compare_mask(bx.REG_LATENCY_MAX) == 0
    path = tmp_path / "records.txt"
    bx.write_records(path, [[1, 2], [0xFFFFFFFFFFFFFFFF]])
    assert path.read_text().splitlines() == [
        "O 0000000000000001 0", "O 0000000000000002 1",
        "O ffffffffffffffff 1"]
    writes = [(0x0, 1, 0xFF), (0x8, 2, 0xFF), (0x18, 3, 0x0F)]
    txns, cycle = bx.image_transactions(writes, [(0x18, 7)], burst=True)
    assert [(t.addr, len(t.beats)) for t in txns[:2]] == [(0x0, 2), (0x18, 1)]
    assert isinstance(txns[2], bx.RegWrite) and cycle == 4


# =============================================================================
# Float twin and failure sweep
# =============================================================================

def test_float_twin_agrees_on_easy_windows(gross_tables):
    rng = np.random.default_rng(11)
    table = gross_tables[1]
    graph = decoder.WindowGraph(decoder.engine_table_from_compiled(table), 4)
    for config in CONFIGS[:4]:
        e = (rng.random((4, table.n)) < 0.01).astype(np.uint8)
        f = np.zeros((4, table.m), np.uint8)
        det = gf2.detectors(table.h, e, f).ravel()
        prior = np.concatenate([np.where(e, -6.0, 9.0).ravel(),
                                np.full(4 * table.m, 9.0)])
        out = floatmodel.decode_float(graph, prior, det, config)
        ints = decoder.decode(graph, (4 * prior).astype(int), det, config)
        assert out.converged and ints.converged
        assert np.array_equal(out.state, ints.state)
        assert np.array_equal(out.state[:4 * table.n], e.ravel().astype(bool))


def test_logical_judge_on_toric_code(toric):
    judge = floatmodel.LogicalJudge(toric.hx, toric.hz, toric.masks(0), 2)
    logical = toric.masks(1)[0]
    assert judge.classify(np.zeros(8, np.uint8)) == (0, 0)
    assert judge.classify(logical) != (0, 0)
    assert judge.classify(toric.hz[0]) == (0, 0)


def test_failure_sweep_smoke(toric, small_tables):
    trace = []
    result = floatmodel.compare_failure_rates(
        14, "toric8", sigma=0.4, w=3, c=1, rounds_per_stream=9,
        params=SMALL, tables=small_tables, trace=trace)
    assert result.windows == 14
    assert 0 < result.failures["int"] <= 14
    assert 0 < result.failures["float"] <= 14

    # the sweep's bit-exact side and the block model agree on stream 0
    seed = stim.SEEDS["stats"]
    txns, cycle = setup(toric, small_tables, SMALL, sigma=0.4)
    stimulus = stim.generate(toric, 9, seed, sigma_x=0.4, sigma_z=0.4,
                             start_cycle=cycle + 16)
    txns += beats_of(stimulus)
    end = stimulus.beats[-1].cycle
    txns.append(bx.RegWrite(end + 5, bx.REG_CTRL, CTRL_ENABLE | CTRL_DRAIN))
    model = bx.BlockModel(SMALL).run(txns).finish(end + 100)
    swept = {(w, p): net for kind, s, w, p, net in trace
             if kind == "int" and s == 0}
    assert len(model.windows) == 8 == len(swept) // 2
    for view in model.windows:
        for p in (0, 1):
            assert np.array_equal(view.types[p]["net"], swept[view.number, p])


# =============================================================================
# Post-processing
# =============================================================================

def _cluster_system(h, variables, checks, seeds):
    """Matrix and right-hand side of a cluster, built here from H."""
    rows = []
    for j, t in checks:
        row = []
        for kind, r, index in variables:
            if kind == osd.DATA:
                row.append(int(r == t and h[j, index]))
            else:
                row.append(int(index == j and r in (t, t - 1)))
        rows.append(row)
    rhs = [int(c in seeds) for c in checks]
    return np.array(rows, dtype=np.uint8), np.array(rhs, dtype=np.uint8)


@pytest.mark.parametrize("name", ["toric8", "bb72"])
def test_osd_core_against_galois(name):
    import galois

    field2 = galois.GF(2)
    code = codes.get(name)
    h = code.h(0)
    rows, columns = osd.rows_of_h(h), osd.columns_of_h(h)
    rng = np.random.default_rng(7)
    seen = {"corrected": 0, "inconsistent": 0, "deficient": 0}
    for trial in range(150):
        commit = int(rng.integers(1, 4))
        count = int(rng.integers(1, 5))
        pool = [(j, t) for t in range(commit) for j in range(h.shape[0])]
        picks = rng.choice(len(pool), size=count, replace=False)
        seeds = [pool[i] for i in picks]
        weights = {}

        def reliability(variable):
            return weights.setdefault(variable, int(rng.integers(0, 8)))

        out = osd.osd_core(seeds, reliability, rows, columns, commit,
                           decisions=lambda v: 0)
        if out.failed and out.reason != osd.FAIL_INCONSISTENT:
            continue
        keys = [osd.sort_key(v, weights[v]) for v in out.variables]
        assert keys == sorted(keys)
        assert out.checks[:len(seeds)] == seeds
        a, b = _cluster_system(h, out.variables, out.checks, set(seeds))
        ga, gb = field2(a), field2(b[:, None])
        rank_a = int(np.linalg.matrix_rank(ga))
        solvable = rank_a == int(np.linalg.matrix_rank(np.hstack([ga, gb])))
        assert out.corrected == solvable and out.failed == (not solvable)
        if rank_a < len(out.variables):
            seen["deficient"] += 1
        if solvable:
            seen["corrected"] += 1
            x = np.array([int(v in out.flips) for v in out.variables],
                         dtype=np.uint8)
            assert np.array_equal(np.array(ga @ field2(x)), b)
            assert [v for v, bit in out.decisions.items() if bit] == \
                out.flips
        else:
            seen["inconsistent"] += 1
    assert seen["corrected"] and seen["deficient"]
    if name == "toric8":
        assert seen["inconsistent"]


def test_osd_core_failure_order():
    h = codes.get("bb72").h(0)
    rows, columns = osd.rows_of_h(h), osd.columns_of_h(h)
    flat = lambda v: 0  # noqa: E731
    seeds = [(j, t) for t in range(4) for j in range(33)]
    assert osd.osd_core(seeds, flat, rows, columns, 2).fields == \
        (0, 0, 1, osd.FAIL_CHECKS)
    seeds = [(j, 0) for j in range(20)]
    assert osd.osd_core(seeds, flat, rows, columns, 1).fields == \
        (0, 0, 1, osd.FAIL_VARS)
    assert osd.osd_core([], flat, rows, columns, 1).fields == (1, 0, 0, 0)

    # weight-8 columns: 34 variables bring in 136 checks
    heavy = np.zeros((136, 17), dtype=np.uint8)
    heavy[np.arange(136), np.arange(136) // 8] = 1
    rows, columns = osd.rows_of_h(heavy), osd.columns_of_h(heavy)
    out = osd.osd_core([(8 * q, 0) for q in range(17)], flat, rows, columns,
                       1)
    assert out.fields == (0, 0, 1, osd.FAIL_CHECKS)
    assert len(out.variables) == 34 and len(out.checks) == 136
    out = osd.osd_core([(8 * q, 0) for q in range(16)], flat, rows, columns,
                       1)
    assert out.fields == (0, 1, 0, 0) and len(out.checks) == 128


def test_osd_core_sizes():
    """Reduced list sizes fail at their own limits and agree below them."""
    h = codes.get("bb72").h(0)
    rows, columns = osd.rows_of_h(h), osd.columns_of_h(h)
    rng = np.random.default_rng(11)
    seen = {"same": 0, "vars": 0, "checks": 0}
    for trial in range(300):
        commit = int(rng.integers(1, 4))
        pool = [(j, t) for t in range(commit) for j in range(h.shape[0])]
        count = int(rng.integers(1, min(len(pool), 80)))
        seeds = [pool[i] for i in rng.choice(len(pool), size=count, replace=False)]
        weights = {}

        def reliability(variable):
            return weights.setdefault(variable, int(rng.integers(0, 16)))

        full = osd.osd_core(seeds, reliability, rows, columns, commit)
        assert osd.osd_core(seeds, reliability, rows, columns, commit,
                            osd_vars=osd.OSD_VARS, osd_checks=osd.OSD_CHECKS) == full
        small = osd.osd_core(seeds, reliability, rows, columns, commit,
                             osd_vars=32, osd_checks=64)
        if len(seeds) > 64:
            want = osd.FAIL_CHECKS
        elif full.reason == osd.FAIL_VARS or len(full.variables) > 32:
            want = osd.FAIL_VARS
        elif len(full.checks) > 64:
            want = osd.FAIL_CHECKS
        else:
            want = None
        if want is None:
            seen["same"] += 1
            assert (small.fields, small.flips, small.pivots) == \
                (full.fields, full.flips, full.pivots)
            assert small.matrix == [(row & ((1 << osd.RHS_BIT) - 1))
                                    | (((row >> osd.RHS_BIT) & 1) << 32)
                                    for row in full.matrix]
        else:
            seen["vars" if want == osd.FAIL_VARS else "checks"] += 1
            assert small.fields == (0, 0, 1, want)
    assert all(seen.values()), seen

    # weight-8 columns: 16 variables bring in 64 checks, 18 bring in 72
    heavy = np.zeros((136, 17), dtype=np.uint8)
    heavy[np.arange(136), np.arange(136) // 8] = 1
    rows, columns = osd.rows_of_h(heavy), osd.columns_of_h(heavy)
    flat = lambda v: 0  # noqa: E731
    out = osd.osd_core([(8 * q, 0) for q in range(8)], flat, rows, columns, 1,
                       osd_vars=32, osd_checks=64)
    assert out.fields == (0, 1, 0, 0) and len(out.checks) == 64
    out = osd.osd_core([(8 * q, 0) for q in range(9)], flat, rows, columns, 1,
                       osd_vars=32, osd_checks=64)
    assert out.fields == (0, 0, 1, osd.FAIL_CHECKS) and len(out.checks) == 72


def test_osd_reliability_of_older_best_state():
    # flooding, best state one iteration older than the newest copy
    result = decoder.DecodeResult(state=np.array([False, True]))
    result.newest = np.array([-72, 1])
    result.source = None
    assert osd.readout_reliability(result).tolist() == [0, 0]
    result.newest = np.array([40, -3])
    assert osd.readout_reliability(result).tolist() == [40, 3]
    result.source = np.array([2, -80])
    assert osd.readout_reliability(result).tolist() == [2, 80]


@pytest.mark.parametrize("flooding", [False, True])
def test_osd_source_of_decode(small_tables, flooding):
    graph = decoder.WindowGraph(
        decoder.engine_table_from_compiled(small_tables[0]), 3)
    rng = np.random.default_rng(3)
    config = decoder.DecodeConfig(cap=3, flooding=flooding, restarts=1)
    checked = older = 0
    for _ in range(40):
        prior = rng.integers(-60, 60, size=graph.size)
        det = rng.integers(0, 2, size=3 * graph.m)
        result = decoder.decode(graph, prior, det, config)
        reliability = osd.readout_reliability(result)
        if result.source is not None:
            assert np.array_equal(result.source < 0, result.state)
            checked += 1
        else:
            older += 1
            disagree = (result.newest < 0) != result.state
            assert not np.any(reliability[disagree])
    assert checked and older


def _osd_regs(word=0):
    return [(bx.REG_CFG_ALGO, (12 << 4) | 4 | word),
            (bx.REG_CFG_ITER, 2)]


def test_osd_windows_satisfy_committed_detectors(toric, small_tables):
    model, _ = run_small(toric, small_tables, rounds=24, regs=_osd_regs(),
                         sigma_x=0.42, sigma_z=0.42)
    h = [toric.h(p) for p in (0, 1)]
    outcomes = {"corrected": 0, "satisfied": 0, "failed": 0, "off": 0}
    for view, record in zip(model.windows, model.records):
        for p in (0, 1):
            entry = view.types[p]
            out = entry["result"].osd
            bits = (record[1] >> 34) & 0x3FF
            assert (bits >> p) & 1 == int(out.corrected)
            assert (bits >> (2 + p)) & 1 == int(out.failed)
            assert (bits >> (4 + 2 * p)) & 3 == out.reason
            assert (bits >> (8 + p)) & 1 == int(out.satisfied)
            if not out.ran:
                outcomes["off"] += 1
                assert entry["result"].converged
                continue
            assert out.satisfied + out.corrected + out.failed == 1
            r = view.commit
            got = gf2.detectors(h[p], entry["e"], entry["f"])[:r]
            if out.failed:
                outcomes["failed"] += 1
                continue
            outcomes["satisfied" if out.satisfied else "corrected"] += 1
            assert np.array_equal(got, entry["detectors"][:r])
    assert outcomes["corrected"] and outcomes["off"]
    events = counts(model, "OSD_CORRECTED", "OSD_FAILED")
    corrected = sum(any(t["result"].osd.corrected for t in v.types)
                    for v in model.windows)
    failed = sum(any(t["result"].osd.failed for t in v.types)
                 for v in model.windows)
    assert events == {"OSD_CORRECTED": corrected, "OSD_FAILED": failed}


def test_osd_off_leaves_records(toric, small_tables):
    plain, _ = run_small(toric, small_tables, rounds=16, sigma_x=0.42,
                         sigma_z=0.42, regs=[(bx.REG_CFG_ITER, 2)])
    assert all(t["result"].osd is None for v in plain.windows
               for t in v.types)
    assert all(not (r[1] >> 34) for r in plain.records)
    fits = bx.BlockModel.__init__.__defaults__
    assert fits[-1] is None
    late, _ = run_small(toric, small_tables, rounds=16, sigma_x=0.42,
                        sigma_z=0.42, regs=_osd_regs(),
                        model_options={"osd_fits": False})
    for view, record, base in zip(late.windows, late.records, plain.records):
        for p in (0, 1):
            result = view.types[p]["result"]
            assert not result.osd.ran
            assert result.budget_limited == (not result.converged)
        assert record[1] >> 34 == 0
        assert record[2:] == base[2:]


def test_osd_column_weight_refusal(toric, small_tables):
    code_z = dict(image.register_values(*small_tables))[bx.REG_CODE_Z]
    assert (code_z >> 12) & 0xF == 2
    heavy = _osd_regs() + [(bx.REG_CODE_Z, (code_z & ~0xF000) | (9 << 12))]
    txns, cycle = setup(toric, small_tables, SMALL, regs=heavy)
    txns += [bx.RegRead(cycle, bx.REG_STATUS),
             bx.RegWrite(cycle + 1, bx.REG_CFG_ALGO, 12 << 4),
             bx.RegWrite(cycle + 1, bx.REG_CRC_EXPECT, 0),
             bx.RegWrite(cycle + 2, bx.REG_CTRL, CTRL_SWAP),
             bx.RegRead(cycle + 5, bx.REG_STATUS)]
    model = bx.BlockModel(SMALL).run(txns)
    refused, accepted = model.reads[-2][2], model.reads[-1][2]
    assert (refused >> 2) & 1 and (refused >> 3) & 7 == bx.REFUSE_OSD
    assert accepted & 1 and not (accepted >> 2) & 1
    assert counts(model, "SWAP_REFUSE", "CRC") == \
        {"SWAP_REFUSE": 1, "CRC": 0}
    assert model.config.colw == (2, 9) and not model.config.decode.osd


def test_osd_counter_map():
    model = bx.BlockModel(SMALL)
    for i in range(15, 18):
        assert not model.mapped(bx.REG_COUNTER0 + 4 * i)
    assert model.mapped(0x148) and model.mapped(0x14C)
    assert not model.mapped(0x150)
    assert bx.FAULT["OSD_CORRECTED"] == 18 and bx.FAULT["OSD_FAILED"] == 19
    assert bx.IRQ_MASK == (1 << 20) - 1
