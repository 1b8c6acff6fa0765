# =============================================================================
# test_gkp_llr.py : tol_gkp_llr accuracy sweep and table port tests
# =============================================================================
"""Drive tb_gkp_llr from stimulus files and check its outputs in Python.

Expected LLRs come from the integer definition of the LLR (gkp_llr_model)
and from SciPy's float64 logsumexp, never from the design.
"""

import importlib.util
import math
import re
from pathlib import Path

import numpy as np
import pytest
from scipy.special import logsumexp

import vsim

BUILD_NAME = "gkp_llr"
OUT = vsim.out_dir(BUILD_NAME)
SOURCES = [
    vsim.RTL / "tol_pkg.sv",
    vsim.RTL / "tol_lse_table.sv",
    vsim.RTL / "tol_lse.sv",
    vsim.RTL / "tol_ram_1r1w.sv",
    vsim.RTL / "tol_gkp_llr_lane.sv",
    vsim.RTL / "tol_gkp_llr.sv",
    vsim.TB / "tb_gkp_llr.sv",
]

# =============================================================================
# Formats and limits
# =============================================================================
LANES = 8
ENTRIES = 4
SAMPLES = 1152 + 576
BEATS = SAMPLES // LANES
WORDS = SAMPLES // ENTRIES
NOISE_C_MIN = 1986
NOISE_C_MAX = 17872
LLR_MAX = 511
ACCURACY = 0.25
SIGMAS = np.linspace(0.15, 0.45, 32)

ITEM_BEAT, ITEM_OPEN, ITEM_CLOSE, ITEM_ERASED, ITEM_DRAIN = range(5)
ITEM_OP_ITEM, ITEM_OP_IDLE, ITEM_OP_SYNC, ITEM_OP_END = range(4)
TAB_OP_WRITE, TAB_OP_READ, TAB_OP_IDLE, TAB_OP_SYNC, TAB_OP_END = range(5)


# =============================================================================
# Integer reference model
# =============================================================================
def lse_table(frac, idx_frac):
    """Correction table of ln(1 + e^-d), rounded to frac fractional bits."""
    return np.array([math.floor(math.log1p(math.exp(-(i + 0.5) / (1 << idx_frac)))
                                * (1 << frac) + 0.5)
                     for i in range(8 << idx_frac)], dtype=np.int64)


def lse_model(a, b, frac=8, idx_frac=5):
    """Fixed-point lse(a, b) = max + T(|a - b|) on integer arrays."""
    table = lse_table(frac, idx_frac)
    index = np.abs(a - b) >> (frac - idx_frac)
    near = index < len(table)
    correction = np.where(near, table[np.minimum(index, len(table) - 1)], 0)
    return np.maximum(a, b) + correction


def wrap_code(code):
    """Wrap 16-bit sample codes to the signed 13-bit Q1.12 value."""
    low = np.asarray(code, dtype=np.int64) & 0x1FFF
    return low - ((low & 0x1000) << 1)


def gkp_llr_model(x13, cq):
    """Bit-exact LLR (Q8.2) of wrapped samples x13 with noise entries cq."""
    x13 = np.asarray(x13, dtype=np.int64)
    cq = np.asarray(cq, dtype=np.int64)
    energy = {n: -((cq * (x13 + 4096 * n) ** 2) >> 24) for n in range(-2, 3)}
    even = lse_model(lse_model(energy[-2], energy[0]), energy[2])
    odd = lse_model(energy[-1], energy[1])
    return np.clip((even - odd + 32) >> 6, -LLR_MAX, LLR_MAX)


def gkp_llr_float(x, c):
    """Float64 LLR in nats: logsumexp over even n minus odd n, n = -2 .. 2."""
    x = np.asarray(x, dtype=np.float64)[..., None]
    c = np.asarray(c, dtype=np.float64)[..., None]
    even = logsumexp(-c * (x + np.array([-2.0, 0.0, 2.0])) ** 2, axis=-1)
    odd = logsumexp(-c * (x + np.array([-1.0, 1.0])) ** 2, axis=-1)
    return even - odd


def noise_entry(sigma):
    """Q8.8 noise entry of sigma, rounded and clamped."""
    value = math.floor(math.pi / (2.0 * sigma * sigma) * 256.0 + 0.5)
    return min(max(value, NOISE_C_MIN), NOISE_C_MAX)


# =============================================================================
# Noise table model
# =============================================================================
class NoiseTable:
    """Host view of the four noise tables (type x copy); -1 is never written."""

    def __init__(self):
        self.entries = np.full((2, 2, WORDS * ENTRIES), -1, dtype=np.int64)

    def write(self, typ, copy, index, data, strobe):
        """Apply one table write; return the number of clamped entries."""
        clamps = 0
        for entry in range(ENTRIES):
            bytes_on = (strobe >> (2 * entry)) & 3
            if bytes_on == 0:
                continue
            new = (data >> (16 * entry)) & 0xFFFF
            sample = 4 * index + entry
            old = self.entries[typ, copy, sample]
            if bytes_on != 3:
                # the unstrobed byte keeps its stored value, then the entry clamps
                assert old >= 0, "partial write to an entry that was never written"
                keep = 0xFF00 if bytes_on == 1 else 0x00FF
                new = (int(old) & keep) | (new & ~keep & 0xFFFF)
            fitted = min(max(new, NOISE_C_MIN), NOISE_C_MAX)
            clamps += fitted != new
            self.entries[typ, copy, sample] = fitted
        return clamps

    def read(self, typ, copy, index):
        words = self.entries[typ, copy, 4 * index:4 * index + 4]
        assert (words >= 0).all(), "read of an entry that was never written"
        return sum(int(v) << (16 * e) for e, v in enumerate(words))


def pack_word(values):
    return sum((int(v) & 0xFFFF) << (16 * e) for e, v in enumerate(values))


# =============================================================================
# Scenario: stimulus files and expected results
# =============================================================================
class Scenario:
    """Two stimulus streams split into phases by barriers.

    Beats of a phase read the table as it stood at the start of the phase, so
    host writes in a phase must avoid every copy that its beats read.
    """

    def __init__(self, name):
        self.name = name
        self.table = NoiseTable()
        self.item_rows = []
        self.tab_lines = []
        self.expect_reads = []
        self.expect_writes = []
        self.expect_items = []
        self.phase_items = []
        self.phase_written = set()
        self.snapshot = self.table.entries.copy()
        self.syncs = 0

    # table stream
    def write(self, typ, copy, index, values=None, data=None, strobe=0xFF):
        if data is None:
            data = pack_word(values)
        self.tab_lines.append(f"{TAB_OP_WRITE} {typ} {copy} {index} {data:016x} {strobe:02x}")
        self.expect_writes.append((index, self.table.write(typ, copy, index, data, strobe)))
        self.phase_written.add(copy)

    def read(self, typ, copy, index):
        self.tab_lines.append(f"{TAB_OP_READ} {typ} {copy} {index} 0 0")
        self.expect_reads.append(self.table.read(typ, copy, index))

    def tab_idle(self, cycles):
        self.tab_lines.append(f"{TAB_OP_IDLE} {cycles} 0 0 0 0")

    def load(self, typ, copy, values):
        for index in range(WORDS):
            self.write(typ, copy, index, values[4 * index:4 * index + 4])

    # item stream
    def items(self, kind, typ, copy, beat, erase, slot, tag, codes):
        """Queue items; every argument is an array of the item count."""
        count = len(kind)
        rows = np.zeros((count, 16), dtype=np.int64)
        rows[:, 0] = ITEM_OP_ITEM
        for column, values in enumerate([kind, typ, copy, beat, erase, slot, tag], start=1):
            rows[:, column] = values
        rows[:, 8:] = codes
        self.item_rows.append(rows)
        self.phase_items.append(rows)

    def item_idle(self, cycles):
        self.item_rows.append(np.array([[ITEM_OP_IDLE, cycles] + [0] * 14], dtype=np.int64))

    def sync(self):
        self._close_phase()
        row = np.array([[ITEM_OP_SYNC, self.syncs] + [0] * 14], dtype=np.int64)
        self.item_rows.append(row)
        self.tab_lines.append(f"{TAB_OP_SYNC} {self.syncs} 0 0 0 0")
        self.syncs += 1

    def _close_phase(self):
        if self.phase_items:
            rows = np.concatenate(self.phase_items)
            beats = rows[rows[:, 1] == ITEM_BEAT]
            read_copies = set(beats[:, 3].tolist())
            assert not (read_copies & self.phase_written), "host write to a copy in use"
            self.expect_items.append(expected_items(rows, self.snapshot))
        self.phase_items = []
        self.phase_written = set()
        self.snapshot = self.table.entries.copy()

    def write_files(self):
        self.sync()
        self.item_rows.append(np.array([[ITEM_OP_END] + [0] * 15], dtype=np.int64))
        self.tab_lines.append(f"{TAB_OP_END} 0 0 0 0 0")
        OUT.mkdir(parents=True, exist_ok=True)
        item_path = OUT / f"{self.name}_items.in"
        tab_path = OUT / f"{self.name}_tabs.in"
        np.savetxt(item_path, np.concatenate(self.item_rows), fmt="%d")
        tab_path.write_text("\n".join(self.tab_lines) + "\n")
        return item_path, tab_path


def expected_items(rows, entries):
    """Expected output rows: head fields then the eight LLRs."""
    kind, typ, copy, beat, erase = (rows[:, k] for k in range(1, 6))
    samples = beat[:, None] * LANES + np.arange(LANES)
    is_beat = kind == ITEM_BEAT
    cq = entries[typ[:, None], copy[:, None], np.where(is_beat[:, None], samples, 0)]
    assert (cq[is_beat] >= 0).all(), "beat reads an entry that was never written"
    llr = gkp_llr_model(wrap_code(rows[:, 8:]), np.maximum(cq, 0))
    erased = ((erase[:, None] >> np.arange(LANES)) & 1) == 1
    llr[erased | ~is_beat[:, None]] = 0
    return np.concatenate([rows[:, 1:8], llr], axis=1)


# =============================================================================
# Running the testbench
# =============================================================================
class Result:
    def __init__(self, items, reads, writes, latency, waits, log):
        self.items = items
        self.reads = reads
        self.writes = writes
        self.latency = latency
        self.waits = waits
        self.log = log


def run_scenario(binary, scenario, max_cycles=2_000_000):
    item_path, tab_path = scenario.write_files()
    prefix = OUT / scenario.name
    code, log = vsim.run(binary, [f"items={item_path}", f"tabs={tab_path}", f"out={prefix}",
                                  f"max_cycles={max_cycles}"])
    (OUT / f"{scenario.name}.log").write_text(log)
    assert code == 0, f"testbench exit code {code}:\n{log[-3000:]}"
    assert "TB DONE" in log, log[-3000:]
    assert "Assertion failed" not in log and "%Error" not in log, log[-3000:]
    latency = [int(line.split()[1]) for line in log.splitlines() if line.startswith("LLR_LATENCY")]
    assert len(latency) == 1, log[-3000:]

    text = Path(f"{prefix}_items.txt").read_text().split()
    items = np.array(text, dtype=np.int64).reshape(-1, 16)
    reads = [int(line, 16) for line in Path(f"{prefix}_reads.txt").read_text().split()]
    writes = []
    for line in Path(f"{prefix}_writes.txt").read_text().splitlines():
        fields = line.split()
        assert fields[0] != "stray", f"clamp count outside a write: {line}"
        writes.append((int(fields[0]), int(fields[1])))
    waits = np.array(Path(f"{prefix}_waits.txt").read_text().split(), dtype=np.int64).reshape(-1, 2)
    return Result(items, reads, writes, latency[0], waits, log)


def check_result(scenario, result, delay_max=0):
    """Compare every output with the scenario's expectations. Items may be
    up to delay_max cycles late where a host read was given a beat's slot."""
    expect = np.concatenate(scenario.expect_items) if scenario.expect_items else \
        np.zeros((0, 15), dtype=np.int64)
    assert result.items.shape[0] == expect.shape[0], "output item count"
    heads = result.items[:, :7]
    assert (heads == expect[:, :7]).all(), "head fields differ"
    late = result.items[:, 7] - result.latency
    assert ((late >= 0) & (late <= delay_max)).all(), f"item delays: {np.unique(late)}"
    mismatch = np.argwhere(result.items[:, 8:] != expect[:, 7:])
    assert len(mismatch) == 0, (
        f"{len(mismatch)} LLR mismatches, first at item {mismatch[0][0]} lane {mismatch[0][1]}: "
        f"got {result.items[mismatch[0][0], 8 + mismatch[0][1]]}, "
        f"expected {expect[mismatch[0][0], 7 + mismatch[0][1]]}")
    assert result.reads == scenario.expect_reads, "read-back data"
    assert result.writes == scenario.expect_writes, "write clamp counts"


# =============================================================================
# Fixtures
# =============================================================================
@pytest.fixture(scope="module")
def binary():
    return vsim.build("tb_gkp_llr", SOURCES, BUILD_NAME)


def sweep_group(step):
    """Type and copy of sigma point step; neighbours always differ in copy."""
    return (step // 2) % 2, step % 2


@pytest.fixture(scope="module")
def sweep(binary):
    """All 65,536 codes at every sigma point, each point on its own table."""
    scenario = Scenario("sweep")
    cq = [noise_entry(s) for s in SIGMAS]
    codes = np.arange(1 << 16, dtype=np.int64).reshape(-1, LANES)
    beats = np.arange(codes.shape[0], dtype=np.int64)
    count = len(beats)
    typ, copy = sweep_group(0)
    scenario.load(typ, copy, [cq[0]] * SAMPLES)
    scenario.sync()
    for step in range(len(SIGMAS)):
        typ, copy = sweep_group(step)
        scenario.items(np.full(count, ITEM_BEAT), np.full(count, typ), np.full(count, copy),
                       beats % BEATS, np.zeros(count), beats % 32,
                       (step * count + beats) & 0xFFFF, codes)
        if step + 1 < len(SIGMAS):
            scenario.load(*sweep_group(step + 1), [cq[step + 1]] * SAMPLES)
        scenario.sync()
    result = run_scenario(binary, scenario)
    return scenario, result, np.array(cq)


# =============================================================================
# Correction tables
# =============================================================================
def test_lse_table_generated():
    """The committed table file is the generator's output and the formula's."""
    path = vsim.RTL / "gen" / "gen_lse_table.py"
    spec = importlib.util.spec_from_file_location("gen_lse_table", path)
    generator = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(generator)
    text = (vsim.RTL / "tol_lse_table.sv").read_text()
    assert text == generator.render(), "rtl/tol_lse_table.sv differs from its generator"
    for frac, idx_frac in [(8, 5), (4, 4)]:
        body = re.search(rf"LSE_TABLE_F{frac}_I{idx_frac}\[\d+\] = '\{{(.*?)\}};", text, re.S)
        values = [int(v) for v in re.findall(rf"{frac}'d(\d+)", body.group(1))]
        assert values == lse_table(frac, idx_frac).tolist()


# =============================================================================
# Accuracy sweep
# =============================================================================
def test_sweep_bit_exact(sweep):
    """Every output of the sweep equals the integer definition of the LLR."""
    scenario, result, _ = sweep
    assert result.items.shape[0] == len(SIGMAS) * (1 << 16) // LANES
    check_result(scenario, result)


def test_sweep_back_to_back(sweep):
    """Beats go in every cycle and come out after the fixed latency."""
    _, result, _ = sweep
    cycles = int(result.log.split("TB DONE cycles")[1].split()[0])
    beats = result.items.shape[0]
    # table loads overlap the beats, so only the first load and the barriers add
    assert cycles < beats + WORDS + 64 * (len(SIGMAS) + 2), f"{cycles} cycles for {beats} beats"
    print(f"LLR_LATENCY {result.latency}, {cycles} cycles for {beats} beats")


def test_sweep_accuracy(sweep):
    """|LLR/4 - float64 reference| <= 0.25 at every code and sigma point."""
    _, result, cq = sweep
    llr = result.items[:, 8:].reshape(len(SIGMAS), -1) / 4.0
    x = wrap_code(np.arange(1 << 16)) / 4096.0
    c = np.pi / (2.0 * SIGMAS ** 2)
    reference = gkp_llr_float(x[None, :], c[:, None])
    limit = LLR_MAX / 4.0
    inside = np.abs(reference) <= limit
    error = np.abs(llr - np.clip(reference, -limit, limit))
    sign_ok = np.where(inside, True, np.sign(llr) == np.sign(reference))
    worst = np.unravel_index(np.argmax(error), error.shape)
    step, code = int(worst[0]), int(worst[1])
    report = [
        f"worst error {error[worst]:.6f} at sigma {SIGMAS[step]:.6f} (Cq {cq[step]}) "
        f"code {code} (0x{code:04x}, x {x[code]:+.6f}): LLR {llr[worst]:+.2f}, "
        f"reference {reference[worst]:+.6f}",
        f"points {error.size}, above {ACCURACY}: {int((error > ACCURACY).sum())}",
        f"points beyond +/-{limit}: {int((~inside).sum())}, wrong sign: {int((~sign_ok).sum())}",
        f"largest |reference| {np.abs(reference).max():.4f}",
    ]
    for step_index, sigma in enumerate(SIGMAS):
        report.append(f"sigma {sigma:.6f} Cq {cq[step_index]:5d} "
                      f"max error {error[step_index].max():.6f}")
    (OUT / "accuracy.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report[:4]))
    assert error.max() <= ACCURACY, report[0]
    assert sign_ok.all(), report[2]


def test_wrap_boundary(sweep):
    """Codes +4096 and -4096 both wrap to x = -1 and give the same LLR."""
    _, result, cq = sweep
    llr = result.items[:, 8:].reshape(len(SIGMAS), -1)
    plus, minus = llr[:, 0x1000], llr[:, 0xF000]
    assert (plus == minus).all()
    assert (plus == gkp_llr_model(np.full(len(SIGMAS), -4096), cq)).all()
    reference = gkp_llr_float(-1.0, np.pi / (2.0 * SIGMAS ** 2))
    assert (np.abs(plus / 4.0 - reference) <= ACCURACY).all()


# =============================================================================
# Directed tests
# =============================================================================
def random_table(rng):
    return rng.integers(NOISE_C_MIN, NOISE_C_MAX + 1, size=SAMPLES)


def random_items(rng, count, groups, beat_share=0.8):
    """Random beats and non-beat items over the given (type, copy) groups."""
    pick = rng.integers(0, len(groups), size=count)
    typ = np.array([groups[g][0] for g in pick])
    copy = np.array([groups[g][1] for g in pick])
    kind = np.where(rng.random(count) < beat_share, ITEM_BEAT,
                    rng.integers(ITEM_OPEN, ITEM_DRAIN + 1, size=count))
    erase = np.where(rng.random(count) < 0.5, 0, rng.integers(0, 256, size=count))
    return dict(kind=kind, typ=typ, copy=copy, beat=rng.integers(0, BEATS, size=count),
                erase=erase, slot=rng.integers(0, 32, size=count),
                tag=rng.integers(0, 1 << 16, size=count),
                codes=rng.integers(0, 1 << 16, size=(count, LANES)))


def queue_items(scenario, rng, items, gap_chance=0.5):
    """Queue items in runs of 1 to 39, some followed by 1 to 3 idle cycles."""
    count = len(items["kind"])
    start = 0
    while start < count:
        run = int(rng.integers(1, 40))
        chunk = {key: value[start:start + run] for key, value in items.items()}
        scenario.items(**chunk)
        start += run
        if rng.random() < gap_chance:
            scenario.item_idle(int(rng.integers(1, 4)))


def test_erasure_and_passthrough(binary):
    """Erased lanes and non-beat items give 0; heads pass through unchanged."""
    rng = np.random.default_rng(11)
    scenario = Scenario("erasure")
    for typ in range(2):
        for copy in range(2):
            scenario.load(typ, copy, random_table(rng))
    scenario.sync()
    groups = [(0, 0), (0, 1), (1, 0), (1, 1)]
    items = random_items(rng, 4000, groups, beat_share=0.75)
    items["erase"][:200] = 0xFF
    queue_items(scenario, rng, items)
    result = run_scenario(binary, scenario)
    check_result(scenario, result)
    llr = result.items[:, 8:]
    erased = ((result.items[:, 4:5] >> np.arange(LANES)) & 1) == 1
    beat = result.items[:, 0:1] == ITEM_BEAT
    assert (llr[erased | ~beat] == 0).all()
    assert (llr[~erased & beat] != 0).mean() > 0.9


def test_clamp(binary):
    """Out-of-range entries are clamped, counted and read back clamped."""
    rng = np.random.default_rng(12)
    scenario = Scenario("clamp")
    for typ in range(2):
        for copy in range(2):
            scenario.load(typ, copy, random_table(rng))
    scenario.sync()
    edges = [0, 1, 1985, 1986, 1987, 9000, 17871, 17872, 17873, 30000, 65535]
    for index in range(120):
        values = [edges[int(v)] for v in rng.integers(0, len(edges), size=ENTRIES)]
        scenario.write(0, 0, index, values)
    scenario.write(0, 0, 120, [0, 0, 0, 0])
    scenario.write(0, 0, 121, [65535, 65535, 65535, 65535])
    scenario.write(0, 0, 122, [1986, 17872, 1986, 17872])
    for index in range(123):
        scenario.read(0, 0, index)
    scenario.sync()
    count = 300
    beats = rng.integers(0, 62, size=count)
    scenario.items(np.full(count, ITEM_BEAT), np.zeros(count), np.zeros(count), beats,
                   np.zeros(count), np.zeros(count), np.arange(count),
                   rng.integers(0, 1 << 16, size=(count, LANES)))
    result = run_scenario(binary, scenario)
    check_result(scenario, result)
    clamps = [count for _, count in result.writes[4 * WORDS:]]
    assert clamps[-3:] == [4, 4, 0]
    assert sum(clamps) > 100


def test_write_strobes(binary):
    """Partial strobes write only their bytes, then clamp the merged entry."""
    rng = np.random.default_rng(13)
    scenario = Scenario("strobes")
    for typ in range(2):
        for copy in range(2):
            scenario.load(typ, copy, random_table(rng))
    scenario.sync()
    patterns = [0x00, 0x01, 0x02, 0x03, 0x0C, 0x30, 0xC0, 0x55, 0xAA, 0x0F, 0xF0, 0x3C, 0xFE,
                0x7F, 0xFF]
    touched = set()
    for step in range(600):
        typ, copy = int(rng.integers(0, 2)), int(rng.integers(0, 2))
        index = int(rng.integers(0, WORDS))
        if step < len(patterns):
            strobe = patterns[step]
        else:
            strobe = int(rng.integers(0, 256))
        data = int(rng.integers(0, 1 << 63)) | (int(rng.integers(0, 2)) << 63)
        if rng.random() < 0.5:
            # mostly in-range merges, so that the byte merge itself is visible
            data = pack_word(rng.integers(NOISE_C_MIN, NOISE_C_MAX + 1, size=ENTRIES))
        scenario.write(typ, copy, index, data=data, strobe=strobe)
        touched.add((typ, copy, index))
        if rng.random() < 0.3:
            scenario.read(typ, copy, index)
        if rng.random() < 0.2:
            scenario.tab_idle(int(rng.integers(1, 4)))
    for typ, copy, index in sorted(touched):
        scenario.read(typ, copy, index)
    scenario.sync()
    items = random_items(rng, 1500, [(0, 0), (0, 1), (1, 0), (1, 1)], beat_share=1.0)
    items["erase"][:] = 0
    queue_items(scenario, rng, items)
    result = run_scenario(binary, scenario)
    check_result(scenario, result)
    assert sum(count for _, count in result.writes[4 * WORDS:]) > 0


def test_copies_and_read_back(binary):
    """Host reads of the copy in use wait for the beats and disturb nothing."""
    rng = np.random.default_rng(14)
    scenario = Scenario("copies")
    for typ in range(2):
        for copy in range(2):
            scenario.load(typ, copy, random_table(rng))
    scenario.sync()
    for active in (0, 1, 0):
        items = random_items(rng, 3000, [(0, active), (1, active)], beat_share=0.9)
        queue_items(scenario, rng, items, gap_chance=0.3)
        for step in range(400):
            typ, copy = int(rng.integers(0, 2)), int(rng.integers(0, 2))
            index = int(rng.integers(0, WORDS))
            if copy != active and rng.random() < 0.5:
                scenario.write(typ, copy, index, rng.integers(0, 1 << 15, size=ENTRIES))
            else:
                scenario.read(typ, copy, index)
        scenario.sync()
    # a read of the copy in use waits through back-to-back beats until it is
    # given a held beat's slot, ceil(SAMPLES / 8) cycles (section 9.3)
    count = 500
    scenario.items(np.full(count, ITEM_BEAT), np.zeros(count), np.zeros(count),
                   np.arange(count) % BEATS, np.zeros(count), np.zeros(count), np.arange(count),
                   rng.integers(0, 1 << 16, size=(count, LANES)))
    scenario.tab_idle(20)
    scenario.read(0, 0, 5)
    scenario.read(1, 0, 5)
    result = run_scenario(binary, scenario)
    check_result(scenario, result, delay_max=2)
    waited = int(result.waits[-2, 0])
    assert BEATS - 2 <= waited <= BEATS, f"read of the copy in use waited {waited} cycles"
    assert result.waits[-1, 0] == 0, "read of the other type waited"
    assert (result.items[:, 7] - result.latency).max() == 1, "no beat was held"


def llr_difference_bounds():
    """Largest and smallest even - odd (Q.8) over every X and in-range Cq."""
    x13 = np.arange(-4096, 4096, dtype=np.int64)[None, :]
    high, low = 0, 0
    for start in range(NOISE_C_MIN, NOISE_C_MAX + 1, 256):
        cq = np.arange(start, min(start + 256, NOISE_C_MAX + 1), dtype=np.int64)[:, None]
        energy = {n: -((cq * (x13 + 4096 * n) ** 2) >> 24) for n in range(-2, 3)}
        even = lse_model(lse_model(energy[-2], energy[0]), energy[2])
        difference = even - lse_model(energy[-1], energy[1])
        high, low = max(high, int(difference.max())), min(low, int(difference.min()))
    return high, low


def test_llr_largest_magnitude(binary):
    """The largest noise entry gives the largest LLRs of both signs, short of LLR_MAX.

    Cq is clamped to NOISE_C_MAX, so |even - odd| stays far below the
    saturation threshold and the saturation of the LLR is never reached.
    """
    high, low = llr_difference_bounds()
    assert (high + 32) >> 6 < LLR_MAX and (low + 32) >> 6 > -LLR_MAX, (high, low)

    scenario = Scenario("largest")
    scenario.load(0, 0, [NOISE_C_MAX] * SAMPLES)
    for index in range(LANES // ENTRIES):
        scenario.write(1, 0, index, [0xFFFF] * ENTRIES)
    scenario.sync()
    codes = np.arange(1 << 16, dtype=np.int64).reshape(-1, LANES)
    count = codes.shape[0]
    beats = np.arange(count, dtype=np.int64)
    scenario.items(np.full(count, ITEM_BEAT), np.zeros(count), np.zeros(count), beats % BEATS,
                   np.zeros(count), beats % 32, beats, codes)
    extreme = np.array([[0, 0x1000, 0xF000, 0x2000, 0, 0x1000, 0xF000, 0x2000]] * 4)
    scenario.items(np.full(4, ITEM_BEAT), np.ones(4), np.zeros(4), np.zeros(4), np.zeros(4),
                   np.zeros(4), np.arange(4), extreme)
    result = run_scenario(binary, scenario)
    check_result(scenario, result)

    llr = result.items[:, 8:]
    top = int(gkp_llr_model(0, NOISE_C_MAX))
    bottom = int(gkp_llr_model(-4096, NOISE_C_MAX))
    assert top == (high + 32) >> 6 and bottom == (low + 32) >> 6, (top, bottom, high, low)
    assert llr.max() == top and llr.min() == bottom
    assert (llr[-4:] == np.array([top, bottom, bottom, top] * 2)).all()
