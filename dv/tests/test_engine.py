# =============================================================================
# test_engine.py : tol_bp_engine against the bit-exact window decoder
# =============================================================================
"""Drive tb_engine through the engine ports and compare every window with
``tolmodel.decoder``.

The tables come from the table compiler and the image writer of the
reference model and are written through the table bus as a host writes
them, the column table included, although it is read only with OSD set. Window priors and
detectors are built from GKP samples of the stimulus noise model and the
bit-exact LLR of ``tolmodel.fixed``. Each window is loaded, started, read
out completely (every data and measurement decision of every round) and
released. Decisions, iterations, restarts and the converged and
budget-limited flags must equal the model. Cycle counts and dependency
stall cycles of every window are written to ``report.txt`` in the build
folder and printed.

A flush case drops ``i_run`` in some of its windows, at a chosen event of
the load or the decode, and holds it low for a number of cycles. Such a
window is abandoned without a record, and every window after it must still
equal the model.
"""

import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np
import pytest

import vsim

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tolmodel import codes, compiler, decoder, fixed, image, osd, stim  # noqa: E402
from tolmodel.bitexact import window_inputs  # noqa: E402

BUILD_NAME = "engine"
OUT = vsim.out_dir(BUILD_NAME)

NCP = 32
NLANE = 2 * NCP
TAIL_COST = 160
STEP_COST = 144
ZERO_COST = 256
FAR = 1 << 24

TAB_ROW, TAB_CMAP, TAB_GROUP, TAB_LAYER = range(4)
TAB_COL = image.TAB_COL

# flush events of tb_engine
ON_LOAD, ON_SLOT, ON_REPLAY, ON_CAND, ON_FIX, ON_RUN, ON_ITER = range(7)

# bits kept by the engine tables, the rest reads back as 0
STORED = {
    TAB_ROW: (1 << 64) - 1,
    TAB_CMAP: sum(0x3F1F << (16 * e) for e in range(4)),
    TAB_GROUP: 0x73F,
    TAB_LAYER: sum(0x3F0F << (16 * e) for e in range(4)),
    TAB_COL: (1 << 64) - 1,
}


# =============================================================================
# Cases
# =============================================================================
@dataclass(frozen=True)
class Flush:
    window: int
    event: int
    count: int
    delay: int = 0
    hold: int = 1


@dataclass(frozen=True)
class Case:
    name: str
    code: str = "gross"
    w: int = 12
    ptype: int = 0
    order: str = "balanced"
    permute: int = 0
    flooding: bool = False
    sum_product: bool = False
    sigma: float = 0.3
    windows: int = 3
    length: int = 0
    cap: int = 24
    restarts: int = 0
    osc: int = 0
    alpha: int = 12
    beta: int = 0
    deadline: int = FAR
    seed: int = 1
    readback: bool = False
    flushes: tuple = ()


CASES = [
    Case("layered_ms_s15", sigma=0.15, windows=4, readback=True),
    Case("layered_ms_s20", sigma=0.20, windows=4, seed=2),
    Case("layered_ms_s30", sigma=0.30, seed=3),
    Case("layered_ms_s42", sigma=0.42, windows=2, seed=4),
    Case("layered_ms_z", ptype=1, sigma=0.22, seed=5),
    Case("layered_ms_beta", sigma=0.22, beta=2, alpha=14, seed=6),
    Case("flooding_ms_s15", flooding=True, sigma=0.15, windows=4, seed=7),
    Case("flooding_ms_s20", flooding=True, sigma=0.20, windows=4, seed=8),
    Case("flooding_ms_s35", flooding=True, sigma=0.35, windows=2, seed=9),
    Case("layered_sp_s20", sum_product=True, sigma=0.20, seed=10),
    Case("flooding_sp_s20", flooding=True, sum_product=True, sigma=0.20, seed=11),
    Case("restarts_osc", sigma=0.30, cap=10, restarts=3, osc=3, seed=12),
    Case("restarts_flooding", flooding=True, sigma=0.42, cap=8, restarts=2, osc=2,
         windows=2, seed=13),
    Case("conflict_table", order="conflict", sigma=0.20, seed=14),
    Case("permuted_checks", permute=5, sigma=0.20, seed=15),
    Case("short_window", length=4, sigma=0.20, seed=16),
    Case("budget_limited", sigma=0.30, deadline=2400, windows=2, seed=17),
    Case("odd_slots", code="cube8", w=3, sigma=0.35, windows=4, seed=18),
    Case("odd_slots_flooding", code="cube8", w=3, flooding=True, sigma=0.35, windows=4,
         seed=19),
    Case("toric8_z", code="toric8", w=5, ptype=1, sigma=0.3, windows=4, seed=20),
    Case("flush_load", sigma=0.25, windows=5, seed=21,
         flushes=(Flush(1, ON_LOAD, 7), Flush(3, ON_LOAD, 59, delay=6, hold=40))),
    Case("flush_layered", sigma=0.35, windows=6, seed=22,
         flushes=(Flush(1, ON_SLOT, 200), Flush(2, ON_REPLAY, 90), Flush(3, ON_ITER, 2),
                  Flush(4, ON_REPLAY, 200, hold=64))),
    Case("flush_flooding", flooding=True, sigma=0.35, windows=5, seed=23,
         flushes=(Flush(1, ON_SLOT, 170), Flush(3, ON_REPLAY, 60, hold=30))),
    Case("flush_restart", sigma=0.42, cap=2, restarts=3, windows=6, seed=24,
         flushes=(Flush(1, ON_CAND, 2, delay=2), Flush(3, ON_FIX, 1, hold=8),
                  Flush(4, ON_RUN, 1, delay=20))),
    Case("flush_decimate", sigma=0.42, cap=1, restarts=2, windows=6, seed=25,
         flushes=(Flush(1, ON_SLOT, 100), Flush(3, ON_SLOT, 60, hold=20))),
    Case("flush_odd_slots", code="cube8", w=3, sigma=0.35, windows=5, seed=26,
         flushes=(Flush(1, ON_REPLAY, 5), Flush(3, ON_SLOT, 4, hold=12))),
    # restarts decided while the next iteration is in flight, which they abort
    Case("restart_abort", code="single4", w=3, sigma=0.45, windows=16, cap=6, restarts=9,
         osc=2, seed=1),
]


# =============================================================================
# Tables and windows
# =============================================================================
_TABLES = {}


# four qubits under one check of each type
SINGLE4 = codes.Code("single4", np.ones((1, 4)), np.ones((1, 4)), "one check per type")


def code_of(case):
    code = SINGLE4 if case.code == "single4" else codes.get(case.code)
    if case.permute:
        code = codes.permute_checks(code, seed=case.permute)
    return code


def length_of(case):
    return case.length or case.w


def default_table(case):
    return case.code == "gross" and case.order == "balanced" and length_of(case) == case.w


def table_of(case):
    key = (case.code, case.w, case.ptype, case.order, case.permute)
    if key not in _TABLES:
        _TABLES[key] = compiler.compile_table(code_of(case), case.ptype, w=case.w,
                                              c=max(1, case.w // 2), order=case.order)
    return _TABLES[key]


def window_set(case, table):
    """Priors and detectors of the case's windows, cut from one stream."""
    code = code_of(case)
    length = length_of(case)
    sigma = stim.sigma_array(code, case.ptype, case.sigma, case.sigma)
    rng = np.random.default_rng(case.seed)
    step = max(1, case.w // 2)
    rounds = step * case.windows + length + 1
    truth = stim._noise(code, case.ptype, rounds, sigma, rng)
    cq = np.array([fixed.clamp_noise(c) for c in image.noise_codes(sigma)])
    llr = [fixed.llr_int(fixed.wrap13(truth["code"][r]), cq) for r in range(rounds)]
    windows = []
    for k in range(case.windows):
        first = 1 + k * step
        prior, det = window_inputs(llr[first:first + length], llr[first - 1],
                                   table.n, table.m, np.zeros(table.m, dtype=bool))
        windows.append((np.asarray(prior, dtype=np.int64), np.asarray(det, dtype=bool)))
    return windows


def expected_of(case, table, prior, det, budget=None):
    graph = decoder.WindowGraph(decoder.engine_table_from_compiled(table), length_of(case))
    config = decoder.DecodeConfig(sum_product=case.sum_product, flooding=case.flooding,
                                  alpha=case.alpha, beta=case.beta, cap=case.cap,
                                  restarts=case.restarts, osc=case.osc)
    return decoder.decode(graph, prior, det, config, budget=budget)


# =============================================================================
# Program
# =============================================================================
def bases(count):
    return list(range(0, count, NLANE))


def program_of(case, table, windows):
    n, m, length = table.n, table.m, length_of(case)
    lines = [f"C {n} {m} {table.g} {table.w} {int(case.sum_product)} {int(case.flooding)} "
             f"{case.alpha} {case.beta} {case.cap} {case.restarts} {case.osc} "
             f"{table.timing.cycles} {TAIL_COST} {STEP_COST} {ZERO_COST}"]
    sections = [(TAB_ROW, image.row_words(table)), (TAB_CMAP, image.cmap_words(table)),
                (TAB_GROUP, image.group_words(table)), (TAB_LAYER, image.layer_words(table)),
                (TAB_COL, image.column_words(table))]
    for select, words in sections:
        for index, data in enumerate(words):
            lines.append(f"T {select} {index} 1 {data & ((1 << 64) - 1):016x} ff")
    readback = []
    if case.readback:
        # a partial write, then reads of both copies
        lines.append(f"T {TAB_ROW} 1 1 {0x0123456789abcdef:016x} 0f")
        for select, words in sections:
            for index in sorted({0, len(words) // 2, len(words) - 1}):
                expected = words[index] & STORED[select]
                if select == TAB_ROW and index == 1:
                    mask = 0xFFFFFFFF
                    expected = ((words[index] & ~mask) | (0x0123456789abcdef & mask)) \
                        & STORED[select]
                lines.append(f"Q {select} {index} 1")
                readback.append((select, index, expected))
        lines.append(f"T {TAB_ROW} 1 1 {image.row_words(table)[1]:016x} ff")
    lines.append("A 1")
    flushed = {flush.window: flush for flush in case.flushes}
    reads = []
    for k, (prior, det) in enumerate(windows):
        flush = flushed.get(k)
        if flush:
            lines.append(f"K {flush.event} {flush.count} {flush.delay} {flush.hold}")
        for t in range(length):
            for base in bases(n):
                lanes = [base + l < n for l in range(NLANE)]
                values = [int(prior[t * n + base + l]) if lanes[l] else 0 for l in range(NLANE)]
                mask = sum(1 << l for l in range(NLANE) if lanes[l])
                lines.append(f"L 0 {t} {base} {mask:x} 0 " + " ".join(map(str, values)))
            for base in bases(m):
                lanes = [base + l < m for l in range(NLANE)]
                values = [int(prior[n * length + t * m + base + l]) if lanes[l] else 0
                          for l in range(NLANE)]
                dets = [bool(det[t * m + base + l]) if lanes[l] else False for l in range(NLANE)]
                mask = sum(1 << l for l in range(NLANE) if lanes[l])
                dmask = sum(1 << l for l in range(NLANE) if dets[l])
                lines.append(f"L 1 {t} {base} {mask:x} {dmask:x} " + " ".join(map(str, values)))
        lines.append(f"S {length} {case.deadline} {case.deadline} 0")
        if flush:
            lines.append("Y")
            continue
        window_reads = []
        for t in range(length):
            for base in bases(n):
                lines.append(f"R 0 {t} {base}")
                window_reads.append((0, t, base))
            for base in bases(m):
                lines.append(f"R 1 {t} {base}")
                window_reads.append((1, t, base))
        lines.append("X")
        reads.append(window_reads)
    lines.append("E")
    return "\n".join(lines) + "\n", reads, readback


# =============================================================================
# Build, run and parse
# =============================================================================
_BINARIES = {}


def binary(ptype):
    if ptype not in _BINARIES:
        sources = vsim.testbench_sources("tol_engine", "tb_engine")
        _BINARIES[ptype] = vsim.build("tb_engine", sources, f"{BUILD_NAME}/type{ptype}",
                                      params={"TYPE": ptype})
    return _BINARIES[ptype]


def run_case(case, options=()):
    table = table_of(case)
    windows = window_set(case, table)
    program, reads, readback = program_of(case, table, windows)
    OUT.mkdir(parents=True, exist_ok=True)
    program_path = OUT / f"{case.name}.prog"
    log_path = OUT / f"{case.name}.log"
    program_path.write_text(program)
    # cycle watchdog: a hung engine fails in simulation, not on the wall clock
    watchdog = 20_000 + 20_000 * len(windows)
    code, output = vsim.run(binary(case.ptype), [f"program={program_path}", f"log={log_path}",
                                                 f"max_cycles={watchdog}", *options],
                            timeout=1800)
    (OUT / f"{case.name}.out").write_text(output)
    assert code == 0, f"tb_engine failed ({code}):\n{output[-3000:]}"
    assert "%Error" not in output and "Assertion failed" not in output, output[-3000:]
    lines = [line.split() for line in log_path.read_text().splitlines()]
    assert lines and lines[-1][0] == "END", "log not closed"
    return table, windows, reads, readback, lines


@dataclass(frozen=True)
class Done:
    start: int
    finish: int
    iterations: int
    restarts: int
    converged: int
    limited: int
    stalls: int
    iter_len: int


def records_of(done):
    """Done lines of the testbench log as records."""
    return [Done(*map(int, line[1:])) for line in done]


def compare_windows(table, length, labels, reads, done, bits, expect):
    """Compare every window's done record and readout words with the model.

    labels names the windows in the order of their done lines, reads holds
    each window's readout requests (meas, t, base) and bits the answers in
    request order. expect(index, record) returns the model's result of the
    window. Returns the list of differences.
    """
    n, m = table.n, table.m
    errors = []
    cursor = 0
    for index, (label, window_reads, record) in enumerate(zip(labels, reads,
                                                               records_of(done))):
        result = expect(index, record)
        got = (min(result.iterations, 255), result.restarts, int(result.converged),
               int(result.budget_limited))
        if (record.iterations, record.restarts, record.converged, record.limited) != got:
            errors.append(f"{label}: iterations {record.iterations} restarts "
                          f"{record.restarts} converged {record.converged} limited "
                          f"{record.limited}, model {got}")
        wrong = 0
        for meas, t, base in window_reads:
            word = bits[cursor]
            cursor += 1
            count = m if meas else n
            for lane in range(min(NLANE, count - base)):
                variable = (n * length + t * m if meas else t * n) + base + lane
                if ((word >> lane) & 1) != int(result.state[variable]):
                    wrong += 1
        if wrong:
            errors.append(f"{label}: {wrong} decisions differ from the model")
    return errors


def check_case(case):
    table, all_windows, reads, readback, lines = run_case(case)
    length = length_of(case)
    flushed = {flush.window for flush in case.flushes}
    windows = [window for k, window in enumerate(all_windows) if k not in flushed]
    numbers = [k for k in range(len(all_windows)) if k not in flushed]
    done = [line for line in lines if line[0] == "D"]
    flushes = [line for line in lines if line[0] == "F"]
    bits = [int(line[1], 16) for line in lines if line[0] == "B"]
    values = [int(line[1], 16) for line in lines if line[0] == "V"]
    errors = []
    report = []

    assert len(values) == len(readback), "table reads answered"
    for (select, index, expected), value in zip(readback, values):
        if value != expected:
            errors.append(f"table {select} word {index}: read {value:016x} "
                          f"expected {expected:016x}")

    assert len(flushes) == len(case.flushes), "every armed flush taken"
    for flush, line in zip(sorted(case.flushes, key=lambda f: f.window), flushes):
        first, last = int(line[3]), int(line[4])
        assert last - first + 1 == flush.hold, f"flush of window {flush.window} held"
        report.append(f"{case.name} window {flush.window}: flushed in cycles {first} to {last}")
    assert len(done) == len(windows), "one done per window"
    assert len(bits) == sum(len(r) for r in reads), "one answer per readout request"
    labels = [f"window {k}" for k in numbers]

    def expect(index, record):
        prior, det = windows[index]
        budget = record.iterations if record.limited else None
        return expected_of(case, table, prior, det, budget)

    errors += compare_windows(table, length, labels, reads, done, bits, expect)
    for k, record in zip(numbers, records_of(done)):
        # the default table never waits and runs at the compiled iteration length
        if default_table(case) and (record.stalls != 0 or record.iter_len != table.timing.cycles):
            errors.append(f"window {k}: {record.stalls} stall cycles and iteration length "
                          f"{record.iter_len}, expected 0 and {table.timing.cycles}")
        report.append(f"{case.name} window {k}: cycles {record.finish - record.start} "
                      f"iterations {record.iterations} restarts {record.restarts} "
                      f"converged {record.converged} limited {record.limited} "
                      f"stalls {record.stalls} iter_len {record.iter_len}")
    with open(OUT / "report.txt", "a") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    assert not errors, "\n".join(errors[:20])


# Listed known issues: the case stays in and is reported, but does not fail CI.
KNOWN_ISSUES = {}


def marked(case, known=None):
    """Parameter of one case, a strict expected failure when known lists it."""
    known = KNOWN_ISSUES if known is None else known
    if case.name in known:
        return pytest.param(case, id=case.name,
                            marks=pytest.mark.xfail(reason=known[case.name], strict=True))
    return pytest.param(case, id=case.name)


@pytest.mark.parametrize("case", [marked(case) for case in CASES])
def test_engine(case):
    check_case(case)


# =============================================================================
# Post-processing reliability
# =============================================================================
# Windows of toric8 at W 2 and C 1 with CFG_ALGO.OSD set, in each of which
# one window's OSD cluster is ordered differently by the newest posterior
# and by the copy or prior that holds the committed state, so that the two
# give different flips. In the first two the committed state was credited
# before the window's last decision (layered, a tie between the two
# iterations; flooding, the priors credited by iteration 0 of nine), and
# section 6.7 takes the newest posterior. In the third a flooding state is
# credited by the last iteration, and the copy that holds it gives the
# reliability.
@dataclass(frozen=True)
class OsdCase:
    case: Case
    window: int
    older: bool


OSD_CASES = [
    OsdCase(Case("osd_layered_older", code="toric8", w=2, cap=2, sigma=0.5, windows=4,
                 seed=285), window=0, older=True),
    OsdCase(Case("osd_flooding_priors", code="toric8", w=2, flooding=True, alpha=9, beta=5,
                 cap=9, sigma=0.45, windows=4, seed=9), window=1, older=True),
    OsdCase(Case("osd_flooding_last", code="toric8", w=2, flooding=True, alpha=9, beta=5,
                 cap=2, sigma=0.45, windows=4, seed=466), window=0, older=False),
]


def decoded_osd(case, table, prior, det, cap=None):
    graph = decoder.WindowGraph(decoder.engine_table_from_compiled(table), length_of(case))
    config = decoder.DecodeConfig(sum_product=case.sum_product, flooding=case.flooding,
                                  alpha=case.alpha, beta=case.beta,
                                  cap=case.cap if cap is None else cap,
                                  restarts=case.restarts, osc=case.osc, osd=True)
    return graph, decoder.decode(graph, prior, det, config)


def post_processed(case, table, prior, det, reliability="model"):
    """The model's window after OSD.

    reliability "held" takes the values that hold the committed state,
    found by decoding again up to the iteration that credited it, and
    "newest" the newest posterior, in place of the rule of the model.
    """
    graph, result = decoded_osd(case, table, prior, det)
    if reliability == "held":
        credited = result.counts.index(result.best_count)
        result.source = decoded_osd(case, table, prior, det, cap=credited + 1)[1].source
    elif reliability == "newest":
        result.source = None
    commit = length_of(case) if length_of(case) < case.w else case.w // 2
    osd.post_process(graph, result, det, commit, osd.columns_of_h(table.h))
    return result


@pytest.mark.parametrize("item", OSD_CASES, ids=[item.case.name for item in OSD_CASES])
def test_osd_reliability(item):
    case = item.case
    table, windows, reads, _, lines = run_case(case, options=["osd=1"])
    done = [line for line in lines if line[0] == "D"]
    bits = [int(line[1], 16) for line in lines if line[0] == "B"]
    flags = [tuple(int(v) for v in line[1:]) for line in lines if line[0] == "O"]
    assert len(done) == len(flags) == len(windows), "one record and OSD result per window"

    # the case still separates the two reliabilities
    prior, det = windows[item.window]
    expected = post_processed(case, table, prior, det)
    other = post_processed(case, table, prior, det, "held" if item.older else "newest")
    assert (expected.source is None) == item.older and not expected.converged
    assert expected.restarts == 0
    assert sorted(expected.osd.flips) != sorted(other.osd.flips), \
        "the case no longer depends on the reliability source"

    errors = []
    results = [post_processed(case, table, *window) for window in windows]
    for k, (flag, result) in enumerate(zip(flags, results)):
        want = tuple(int(v) for v in (result.osd.satisfied, result.osd.corrected,
                                      result.osd.failed, result.osd.reason))
        if flag != want:
            errors.append(f"window {k}: OSD flags {flag}, model {want}")
    errors += compare_windows(table, length_of(case), [f"window {k}" for k in range(len(done))],
                              reads, done, bits, lambda index, _: results[index])
    print(f"{case.name} window {item.window}: model flips {expected.osd.flips}, "
          f"with the other reliability {other.osd.flips}")
    assert not errors, "\n".join(errors)

