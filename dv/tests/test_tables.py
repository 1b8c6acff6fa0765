# =============================================================================
# test_tables.py : codes, table compiler, image, CRC and stimulus
# =============================================================================
"""Self-checking tests of the Python table flow and the stimulus generator."""

import itertools
import math
import re
import sys
import zlib
from pathlib import Path

import numpy as np
import pytest
from scipy.stats import norm

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tolmodel import codes, compiler, gf2, image, stim  # noqa: E402

BUILD = ROOT / "build" / "tables"
PKG = ROOT / "rtl" / "tol_pkg.sv"


# =============================================================================
# Fixtures
# =============================================================================

@pytest.fixture(scope="module")
def gross():
    return codes.gross()


@pytest.fixture(scope="module")
def gross_tables(gross):
    return compiler.compile_pair(gross, 12, 6)


@pytest.fixture(scope="module")
def build_dir():
    BUILD.mkdir(parents=True, exist_ok=True)
    return BUILD


def layer_positions(table):
    return {layer: place for place, layer in enumerate(table.layers)}


def data_slot_banks(table, g, s, t):
    banks = []
    for row in table.columns[g]:
        for column in row[2 * s:2 * s + 2]:
            if column != compiler.COLUMN_NONE:
                banks.append((t * table.n + column) % table.params.NBANK)
    return banks


# =============================================================================
# Codes
# =============================================================================

def test_gross_shape(gross):
    assert gross.n == 144
    for ptype in (0, 1):
        h = gross.h(ptype)
        assert h.shape == (72, 144)
        assert set(h.sum(axis=1).tolist()) == {6}
        assert set(h.sum(axis=0).tolist()) == {3}


def test_gross_commutes(gross):
    gf2.check_css(gross.hx, gross.hz)
    broken = gross.hx.copy()
    broken[0, np.flatnonzero(broken[0] == 0)[0]] ^= 1
    with pytest.raises(AssertionError):
        gf2.check_css(broken, gross.hz)


def test_gross_logicals(gross):
    assert gross.k == 12
    assert gross.n - gf2.rank(gross.hx) - gf2.rank(gross.hz) == 12
    gf2.check_masks(gross.hx, gross.hz, gross.masks(0))
    gf2.check_masks(gross.hz, gross.hx, gross.masks(1))
    assert np.array_equal(gf2.pairing(gross.masks(0), gross.masks(1)),
                          np.eye(12, dtype=np.uint8))


@pytest.mark.parametrize("name", ["toric8", "cube8", "bb72"])
def test_small_codes(name):
    code = codes.get(name)
    gf2.check_css(code.hx, code.hz)
    assert code.k >= 1
    gf2.check_masks(code.hx, code.hz, code.masks(0))
    gf2.check_masks(code.hz, code.hx, code.masks(1))
    assert np.array_equal(gf2.pairing(code.masks(0), code.masks(1)),
                          np.eye(code.k, dtype=np.uint8))
    if name != "bb72":
        assert code.n == 8


def test_small_code_features():
    assert codes.cube8().row_weights(0).max() == 8
    toric = codes.toric8()
    for h in (toric.hx, toric.hz):
        even = h[:, 0::2].sum(axis=1)
        assert np.all(even == 2)


def test_bb288_needs_five_groups():
    code = codes.bb288()
    assert code.k == 12
    groups = compiler.group_rows(code.hx, 32)
    assert len(groups) == 5
    assert max(len(group) for group in groups) <= 32


# =============================================================================
# Compiler, gross code
# =============================================================================

def test_gross_groups(gross, gross_tables):
    for table in gross_tables:
        h = gross.h(table.ptype)
        assert [len(group) for group in table.groups] == [24, 24, 24]
        seen = []
        for g, group in enumerate(table.groups):
            assert len(group) <= compiler.Params().NCP
            assert np.all(h[group].sum(axis=0) <= 1)
            for k, check in enumerate(group):
                assert table.check_group[check] == g
                assert table.check_pos[check] == k
            seen += group
        assert sorted(seen) == list(range(72))


def test_gross_columns(gross, gross_tables):
    for table in gross_tables:
        h = gross.h(table.ptype)
        for g, group in enumerate(table.groups):
            assert table.slots[g] == 4
            for k, check in enumerate(group):
                row = table.columns[g][k]
                used = [c for c in row if c != compiler.COLUMN_NONE]
                assert sorted(used) == np.flatnonzero(h[check]).tolist()
                assert row[6:] == [compiler.COLUMN_NONE] * 2


def test_gross_banks_distinct(gross_tables):
    for table in gross_tables:
        for g in range(table.g):
            for s in range(table.slots[g] - 1):
                for t in range(table.w):
                    banks = data_slot_banks(table, g, s, t)
                    assert len(banks) == 48
                    assert len(set(banks)) == len(banks)
        assert all(cycles == [1, 1, 1] for cycles in table.slot_cycles)


def test_gross_layer_distance(gross, build_dir):
    lines = ["W  G  layers  distance  iteration  stall  first"]
    for w in range(2, 13):
        table = compiler.compile_table(gross, 0, w, 1)
        layers = table.layers
        assert sorted(layers) == [(g, t) for g in range(3) for t in range(w)]
        positions = layer_positions(table)
        length = len(layers)
        distance = length
        for a in layers:
            for b in layers:
                if a >= b:
                    continue
                if a[1] == b[1] or (a[0] == b[0] and abs(a[1] - b[1]) == 1):
                    gap = abs(positions[a] - positions[b])
                    distance = min(distance, gap, length - gap)
        assert distance == table.min_distance
        # three layers of one round bound the distance by W
        assert distance == w
        lines.append(f"{w:<2} 3  {length:<6}  {distance:<8}  "
                     f"{table.timing.cycles:<9}  {table.timing.stall:<5}  "
                     f"{table.timing.first}")
        if w == 12:
            assert distance >= 11
            assert table.timing.stall == 0
    report = "\n".join(lines) + "\n"
    (build_dir / "layer_distance.txt").write_text(report)
    print(report)


@pytest.mark.parametrize("groups,rounds", [(1, 4), (1, 5), (1, 7), (2, 3),
                                           (2, 4), (4, 2)])
def test_layer_sequence_optimal(groups, rounds):
    layers = [(g, t) for g in range(groups) for t in range(rounds)]
    length = len(layers)

    def distance(order):
        best = length
        for i in range(length):
            for j in range(i + 1, length):
                a, b = order[i], order[j]
                if a[1] == b[1] or (a[0] == b[0] and abs(a[1] - b[1]) == 1):
                    best = min(best, j - i, length - j + i)
        return best

    brute = max(distance([layers[0]] + list(rest))
                for rest in itertools.permutations(layers[1:]))
    sequence, found = compiler.layer_sequence(groups, rounds)
    assert sorted(sequence) == sorted(layers)
    assert distance(sequence) == found == brute


def test_gross_iteration_length(gross_tables):
    for table in gross_tables:
        assert table.timing.cycles == 144
        assert table.timing.first == 144
        assert table.timing.stall == 0
        assert table.timing.padding == 0
        assert table.timing.idle == 0


def test_message_memory(gross):
    table = compiler.compile_table(gross, 0, 12, 6)
    assert 12 * sum(table.slots) <= 1152
    with pytest.raises(compiler.TableError):
        compiler.compile_table(gross, 0, 12, 6,
                               compiler.Params(MSG_WORDS_MAX=100))


def test_limits(gross):
    with pytest.raises(compiler.TableError):
        compiler.compile_table(gross, 0, 13, 6)
    with pytest.raises(compiler.TableError):
        compiler.compile_table(gross, 0, 4, 4)
    with pytest.raises(compiler.TableError):
        compiler.compile_table(gross, 0, 3, 1, compiler.Params.small())
    heavy = codes.Code("heavy", np.ones((1, 9), dtype=np.uint8),
                       np.zeros((1, 9), dtype=np.uint8))
    with pytest.raises(compiler.TableError):
        compiler.compile_table(heavy, 0, 3, 1)


# =============================================================================
# Compiler, sequencer replay against hand-worked cases
# =============================================================================

def test_timing_padding_and_stall():
    sequence = [(0, 0), (1, 1), (0, 1), (1, 0)]
    timing = compiler.simulate(sequence, [6, 2], [4, 2], lat=0)
    assert timing.lengths[0] == 28
    assert timing.cycles == 28
    assert timing.stall == 4
    assert timing.padding == 8
    assert timing.idle == 0


# Nine slots, so the last layer reads for 4 cycles with the idle one. (0, 1)
# reads 9..13 behind the writes of (0, 2) and writes until 17, where the next
# (0, 0) may start. Stalls are 3 before (0, 0) and 3 before (0, 1), and the
# padding of (0, 0) to 13 + 4 - 3 = 14 is hidden by its stall.
def test_timing_odd_slot_idle():
    sequence = [(0, 0), (0, 2), (0, 1)]
    timing = compiler.simulate(sequence, [3], [3], lat=0)
    assert timing.idle == 1
    assert timing.first == 17
    assert timing.cycles == 17
    assert timing.stall == 6
    assert timing.padding == 1


# Three independent one-slot layers of 3 cycles. The last one reads 6..10 with
# the idle cycle, and the next read may end no earlier than 10 + 4, so the
# next iteration starts at 11.
def test_timing_odd_slot_idle_padding():
    sequence = [(0, 0), (1, 2), (2, 4)]
    timing = compiler.simulate(sequence, [3, 3, 3], [1, 1, 1], lat=0)
    assert timing.idle == 1
    assert timing.first == 11
    assert timing.cycles == 11
    assert timing.stall == 0
    assert timing.padding == 1


# cube8 X at W = 3: one group of 5 slots and 5 read cycles, LAT 40. Round 2
# reads 100..106 with the idle cycle, round 0 of the next iteration waits for
# the writes of round 1 (100) and is padded to 106 + 6 - 5.
def test_cube8_odd_slot_iteration_length():
    table = compiler.compile_table(codes.cube8(), 0, 3, 1)
    assert table.slots == [5]
    assert table.layers == [(0, 0), (0, 1), (0, 2)]
    assert table.timing.idle == 1
    assert table.timing.cycles == 107
    assert table.timing.first == 107
    registers = dict(image.register_values(table, table))
    assert registers[image.REG_CFG_COST] & 0xFFFF == 107


def test_timing_dependency_latency():
    timing = compiler.simulate([(0, 0), (0, 1)], [4], [4], lat=40)
    assert timing.cycles == 96
    assert timing.stall == 88


# =============================================================================
# Compiler, small instance and test options
# =============================================================================

@pytest.mark.parametrize("name,types", [("toric8", (0, 1)), ("cube8", (0,))])
def test_small_instance(name, types):
    params = compiler.Params.small()
    code = codes.get(name)
    for ptype in types:
        table = compiler.compile_table(code, ptype, 3, 1, params)
        assert all(len(group) == 1 for group in table.groups)
        assert table.g == code.m(ptype)
        assert sorted(table.layers) == [(g, t) for g in range(table.g)
                                        for t in range(3)]
        assert 3 * sum(table.slots) <= params.MSG_WORDS_MAX
        assert table.timing.cycles >= table.timing.read
        if name == "toric8":
            for g in range(table.g):
                for s in range(table.slots[g] - 1):
                    banks = data_slot_banks(table, g, s, 1)
                    assert len(set(banks)) == len(banks) == 2
    if name == "cube8":
        assert compiler.compile_table(code, 0, 3, 1, params).slots == [5]
        with pytest.raises(compiler.TableError, match="G = 6"):
            compiler.compile_table(code, 1, 3, 1, params)


@pytest.mark.parametrize("name,params,types", [
    ("gross", compiler.Params(), (0, 1)),
    ("toric8", compiler.Params.small(), (0, 1)),
    ("cube8", compiler.Params.small(), (0,)),
])
def test_conflict_option(name, params, types):
    code = codes.get(name)
    w = 12 if name == "gross" else 3
    for ptype in types:
        table = compiler.compile_table(code, ptype, w, 1, params,
                                       order="conflict")
        h = code.h(ptype)
        for g, group in enumerate(table.groups):
            for k, check in enumerate(group):
                used = [c for c in table.columns[g][k]
                        if c != compiler.COLUMN_NONE]
                assert sorted(used) == np.flatnonzero(h[check]).tolist()
            for s in range(table.slots[g] - 1):
                banks = data_slot_banks(table, g, s, 0)
                assert len(set(banks)) < len(banks)
                worst = max(banks.count(b) for b in banks)
                assert table.slot_cycles[g][s] == worst
        expected = sum(table.read_cycles(g) for g, _ in table.layers)
        assert table.timing.read == expected
        if name == "gross":
            assert table.timing.cycles > 144


def test_conflict_impossible():
    # eight qubits never share one of 64 banks
    with pytest.raises(compiler.TableError, match="conflict"):
        compiler.compile_table(codes.cube8(), 0, 3, 1, order="conflict")


def test_check_permutation(gross):
    renamed = codes.permute_checks(gross, seed=7)
    perm_x, perm_z = renamed.check_perm
    assert not np.array_equal(perm_x, np.arange(72))
    assert np.array_equal(renamed.hx[perm_x], gross.hx)
    assert np.array_equal(renamed.hz[perm_z], gross.hz)
    assert np.array_equal(renamed.masks(0), gross.masks(0))
    gf2.check_css(renamed.hx, renamed.hz)
    table = compiler.compile_table(renamed, 0, 12, 6)
    for g, group in enumerate(table.groups):
        for k, check in enumerate(group):
            used = [c for c in table.columns[g][k] if c != compiler.COLUMN_NONE]
            assert sorted(used) == np.flatnonzero(renamed.hx[check]).tolist()
    sigma = np.concatenate([np.full(144, 0.3), np.linspace(0.2, 0.4, 72)])
    moved = codes.permute_sigma(sigma, 144, perm_x)
    assert np.allclose(moved[144 + perm_x], sigma[144:])
    stream = stim.generate(renamed, 4, stim.SEEDS["nominal"])
    truth = stream.truth[0]
    assert np.array_equal(truth["s"], (truth["E"].astype(int)
                                       @ renamed.hx.T.astype(int)) % 2)


# =============================================================================
# Image and CRC
# =============================================================================

def pkg_values():
    text = PKG.read_text()
    values = {}
    for name, value in re.findall(
            r"localparam\s+(?:int\s+unsigned|logic\s*\[[^\]]+\])\s+(\w+)\s*=\s*"
            r"([0-9]+'h[0-9A-Fa-f_]+|[0-9]+)\s*;", text):
        if "'h" in value:
            values[name] = int(value.split("'h")[1].replace("_", ""), 16)
        else:
            values[name] = int(value)
    for name, value in re.findall(r"(TAB_\w+)\s*=\s*3'd(\d+)", text):
        values[name] = int(value)
    return values


def test_constants_match_package():
    values = pkg_values()
    names = ["TAB_COPY_BIT", "TAB_TYPE_BIT", "TAB_SEL_LSB", "TAB_INDEX_LSB",
             "TAB_INDEX_W", "TAB_ROW", "TAB_CMAP", "TAB_GROUP", "TAB_LAYER",
             "TAB_MASK", "TAB_NOISE", "ROW_CHECK_LSB", "ROW_COL_LSB",
             "ROW_COL_PITCH", "CMAP_POS_LSB", "CMAP_GROUP_LSB",
             "GRP_ROWS_LSB", "GRP_SLOTS_LSB", "LAY_ROUND_LSB",
             "LAY_GROUP_LSB", "REG_CRC_EXPECT", "REG_CODE_N", "REG_CODE_X",
             "REG_CODE_Z", "REG_CFG_WINDOW", "REG_CFG_COST"]
    for name in names:
        assert values[name] == getattr(image, name), name
    for name in ["TU_TAG_LSB", "TU_TYPE_LSB", "TU_IDX_LSB", "TU_CLIP_LSB",
                 "TU_LEAK_LSB"]:
        assert values[name] == getattr(stim, name), name
    params = compiler.Params()
    for name in ["NCP", "N_MAX", "M_MAX", "G_MAX", "K_MAX", "W_MAX",
                 "ROW_COLS_MAX", "MSG_WORDS_MAX"]:
        assert values[name] == getattr(params, name), name
    assert re.search(r"NBANK\s*=\s*NLANE\s*;", PKG.read_text())
    assert re.search(r"NLANE\s*=\s*2\s*\*\s*NCP\s*;", PKG.read_text())
    assert params.NBANK == 2 * params.NCP
    assert image.noise_codes([0.45])[0] == values["NOISE_C_MIN"]
    assert image.noise_codes([0.15])[0] == values["NOISE_C_MAX"]


def gross_image(gross, gross_tables):
    sigma_x = stim.sigma_array(gross, 0, 0.3, 0.25)
    sigma_z = stim.sigma_array(gross, 1, 0.35, 0.2)
    writes = image.build_image(*gross_tables, sigma_x, sigma_z,
                               compiler.Params())
    return writes, sigma_x, sigma_z


def test_image_decodes(gross, gross_tables):
    writes, sigma_x, sigma_z = gross_image(gross, gross_tables)
    words = {}
    for address, data, strobe in writes:
        assert strobe == 0xFF
        assert address >> 19 == 0 and address & 7 == 0
        key = ((address >> 18) & 1, (address >> 15) & 7, (address >> 3) & 0xFFF)
        assert key not in words
        words[key] = data
    for table, sigma in zip(gross_tables, (sigma_x, sigma_z)):
        p = table.ptype
        for g in range(3):
            for k in range(32):
                low = words[(p, 0, 2 * (g * 32 + k))]
                high = words[(p, 0, 2 * (g * 32 + k) + 1)]
                columns = [(low >> (16 + 11 * i)) & 0x7FF for i in range(4)]
                columns += [(high >> (16 + 11 * i)) & 0x7FF for i in range(4)]
                if k < 24:
                    check = table.groups[g][k]
                    assert low & 0x3FF == check
                    used = sorted(c for c in columns if c != 0x7FF)
                    assert used == np.flatnonzero(table.h[check]).tolist()
                else:
                    assert low & 0x3FF == 0x3FF
                    assert columns == [0x7FF] * 8
                assert high & 0xFFFF == 0
        for j in range(72):
            entry = (words[(p, 1, j // 4)] >> (16 * (j % 4))) & 0xFFFF
            assert table.groups[entry >> 8][entry & 0x1F] == j
        for g in range(3):
            assert words[(p, 2, g)] == 24 | (4 << 8)
        for i in range(36):
            entry = (words[(p, 3, i // 4)] >> (16 * (i % 4))) & 0xFFFF
            assert (entry >> 8, entry & 0xF) == table.layers[i]
        masks = table.masks
        for k in range(12):
            bits = []
            for w in range(18):
                word = words[(p, 4, k * 18 + w)]
                bits += [(word >> b) & 1 for b in range(64)]
            assert bits[:144] == masks[k].tolist()
            assert not any(bits[144:])
        for s in range(144 + 72):
            entry = (words[(p, 5, s // 4)] >> (16 * (s % 4))) & 0xFFFF
            assert entry == math.floor(math.pi / (2 * sigma[s] ** 2) * 256 + 0.5)
        for q in range(144):
            low, high = words[(p, 6, 2 * q)], words[(p, 6, 2 * q + 1)]
            checks = [(low >> (4 + 10 * i)) & 0x3FF for i in range(6)]
            checks += [(high >> (10 * i)) & 0x3FF for i in range(2)]
            count = low & 0xF
            assert checks[:count] == np.flatnonzero(table.h[:, q]).tolist()
            assert not any(checks[count:]) and not high >> 20
    expected = 2 * (3 * 32 * 2 + 18 + 3 + 9 + 12 * 18 + 54 + 2 * 144)
    assert len(writes) == expected


def crc32_reference(data, crc=0):
    crc ^= 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def write_bytes(address, data, strobe):
    payload = list(address.to_bytes(4, "little"))
    for byte in range(8):
        payload.append((data >> (8 * byte)) & 0xFF if strobe >> byte & 1 else 0)
    return bytes(payload)


def test_crc_bytewise():
    writes = [
        (0x00000, 0x0123456789ABCDEF, 0xFF),
        (0x48008, 0xFFFFFFFFFFFFFFFF, 0x0F),
        (0x28010, 0x8000000000000001, 0x81),
        (0x7FFF8, 0xDEADBEEFCAFEF00D, 0x00),
    ]
    stream = b"".join(write_bytes(*w) for w in writes)
    assert image.crc_of(writes) == crc32_reference(stream)
    assert image.crc_of(writes[:1]) == crc32_reference(write_bytes(*writes[0]))
    assert crc32_reference(b"123456789") == 0xCBF43926
    assert image.crc_of(writes) != image.crc_of(writes[::-1])


def test_crc_image(gross, gross_tables):
    writes, _, _ = gross_image(gross, gross_tables)
    stream = b"".join(write_bytes(*w) for w in writes)
    assert image.crc_of(writes) == zlib.crc32(stream)


def test_registers_and_file(gross, gross_tables, build_dir):
    writes, _, _ = gross_image(gross, gross_tables)
    crc = image.crc_of(writes)
    registers = dict(image.register_values(*gross_tables, crc=crc))
    assert registers[0x020] == 144
    assert registers[0x024] == 72 | (3 << 12) | (3 << 16) | (12 << 24)
    assert registers[0x028] == 72 | (3 << 12) | (3 << 16) | (12 << 24)
    assert registers[0x02C] == 12 | (6 << 8)
    assert registers[0x040] == 144 | (256 << 16)
    assert registers[0x018] == crc

    path = build_dir / "gross_image.txt"
    image.write_image_file(path, writes, image.register_values(
        *gross_tables, crc=crc))
    lines = path.read_text().splitlines()
    assert len(lines) == len(writes) + 6
    for line in lines[:len(writes)]:
        assert re.fullmatch(r"T [0-9a-f]{5} [0-9a-f]{16} [0-9a-f]{2}", line)
    for line in lines[len(writes):]:
        assert re.fullmatch(r"R [0-9a-f]{3} [0-9a-f]{8}", line)
    back_writes, back_registers = image.read_image_file(path)
    assert back_writes == writes
    assert dict(back_registers) == registers


def test_small_image(build_dir):
    params = compiler.Params.small()
    code = codes.toric8()
    tables = compiler.compile_pair(code, 3, 1, params)
    sigma = [stim.sigma_array(code, p) for p in (0, 1)]
    writes = image.build_image(*tables, *sigma, params)
    masks = [w for w in writes if (w[0] >> 15) & 7 == image.TAB_MASK]
    assert len(masks) == 2 * code.k * params.MASK_WORDS
    rows = [w for w in writes if (w[0] >> 15) & 7 == image.TAB_ROW]
    assert len(rows) == 2 * 2 * 4
    crc = image.crc_of(writes)
    image.write_image_file(build_dir / "toric8_image.txt", writes,
                           image.register_values(*tables, crc=crc))
    assert image.read_image_file(build_dir / "toric8_image.txt")[0] == writes


# =============================================================================
# Stimulus
# =============================================================================

def odd_rate(sigma):
    total = 0.0
    for k in range(-41, 42, 2):
        total += norm.cdf((k + 0.5) / sigma) - norm.cdf((k - 0.5) / sigma)
    return total


def decode(beats):
    return [dict(stim.split_tuser(b.tuser), lanes=stim.split_tdata(b.tdata),
                 cycle=b.cycle, tlast=b.tlast) for b in beats]


def test_stim_statistics(gross):
    rounds = 300
    stream = stim.generate(gross, rounds, stim.SEEDS["stats"], sigma_x=0.4,
                           sigma_z=0.3)
    for ptype, sigma in ((0, 0.4), (1, 0.3)):
        truth = stream.truth[ptype]
        for name, size in (("e", 144), ("f", 72)):
            rate = truth[name].mean()
            expected = odd_rate(sigma)
            spread = math.sqrt(expected * (1 - expected) / (rounds * size))
            assert abs(rate - expected) < 5 * spread, (ptype, name, rate)
        assert abs(truth["delta"].std() - sigma) < 0.02
        h = gross.h(ptype).astype(int)
        running = np.bitwise_xor.accumulate(truth["e"], axis=0).astype(int)
        assert np.array_equal(truth["s"], (running @ h.T) % 2)
        detectors = gf2.detectors(h, truth["e"], truth["f"])
        measured = truth["s"] ^ truth["f"]
        previous = np.vstack([np.zeros((1, 72), dtype=np.uint8), measured[:-1]])
        assert np.array_equal(detectors, measured ^ previous)
        assert gf2.reproduces_detectors(h, rounds, truth["e"], truth["f"],
                                        detectors)
        flipped = detectors.copy()
        flipped[5, 3] ^= 1
        assert not gf2.reproduces_detectors(h, rounds, truth["e"], truth["f"],
                                            flipped)


def test_stim_beats(gross):
    rounds = 4
    stream = stim.generate(gross, rounds, stim.SEEDS["nominal"])
    fields = decode(stream.beats)
    assert len(fields) == rounds * 2 * 27
    for r in range(rounds):
        burst = fields[r * 54:(r + 1) * 54]
        assert burst[0]["cycle"] == r * 768
        assert [b["cycle"] for b in burst] == list(range(r * 768, r * 768 + 54))
        assert [b["type"] for b in burst] == [0] * 27 + [1] * 27
        assert [b["index"] for b in burst] == list(range(0, 216, 8)) * 2
        assert [b["tlast"] for b in burst] == [0] * 53 + [1]
        assert all(b["tag"] == r for b in burst)
        for b in burst:
            truth = stream.truth[b["type"]]
            for lane in range(8):
                sample = b["index"] + lane
                value = truth["value"][r, sample]
                expected = int(np.clip(np.floor(value * 4096 + 0.5),
                                       -32768, 32767))
                assert b["lanes"][lane] == expected
    again = stim.generate(gross, rounds, stim.SEEDS["nominal"])
    assert again.beats == stream.beats
    other = stim.generate(gross, rounds, stim.SEEDS["faults"])
    assert other.beats != stream.beats


def test_stim_flags_and_small_code():
    code = codes.toric8()
    stream = stim.generate(code, 200, stim.SEEDS["clip"], clip_rate=0.1,
                           leak_rate=0.05)
    fields = decode(stream.beats)
    clips = leaks = lanes = 0
    for b in fields:
        for lane in range(8):
            if b["index"] + lane >= 12:
                assert b["lanes"][lane] == 0
                assert not (b["clip"] >> lane) & 1
                continue
            lanes += 1
            if (b["clip"] >> lane) & 1:
                clips += 1
                assert abs(b["lanes"][lane]) == 32767
            leaks += (b["leak"] >> lane) & 1
    assert abs(clips / lanes - 0.1) < 0.02
    assert abs(leaks / lanes - 0.05) < 0.015


def faulted(code, fault, rounds=8, **options):
    return stim.generate(code, rounds, stim.SEEDS["faults"], faults=[fault],
                         **options)


@pytest.fixture(scope="module")
def bb72():
    return codes.bb72()


def tags_by_burst(fields):
    return [b["tag"] for b in fields]


def test_fault_missing(bb72):
    fields = decode(faulted(bb72, stim.Fault("missing", 3)).beats)
    tags = set(tags_by_burst(fields))
    assert 3 not in tags and {2, 4} <= tags


def test_fault_repeated(bb72):
    fields = decode(faulted(bb72, stim.Fault("repeated", 3)).beats)
    round3 = [b for b in fields if b["tag"] == 3]
    assert len(round3) == 2 * 28
    first = [(b["type"], b["index"], tuple(b["lanes"])) for b in round3[:28]]
    second = [(b["type"], b["index"], tuple(b["lanes"])) for b in round3[28:]]
    assert first == second


def test_fault_late(bb72):
    fields = decode(faulted(bb72, stim.Fault("late", 2, lag=3)).beats)
    order = [b["tag"] for b in fields]
    assert order.index(2) > max(i for i, t in enumerate(order) if t == 5)


def test_fault_out_of_order(bb72):
    fields = decode(faulted(bb72, stim.Fault("out_of_order", 4)).beats)
    order = [b["tag"] for b in fields]
    assert order.index(5) < order.index(4)


def test_fault_corrupt_tag(bb72):
    fields = decode(faulted(bb72, stim.Fault("corrupt_tag", 3, beat=7,
                                             bit=9)).beats)
    odd = [b for b in fields if b["tag"] == 3 ^ (1 << 9)]
    assert len(odd) == 1
    assert len([b for b in fields if b["tag"] == 3]) == 27


def test_fault_tag_jump_and_restart(bb72):
    fields = decode(faulted(bb72, stim.Fault("tag_jump", 3, value=9)).beats)
    firsts = [fields[i]["tag"] for i in range(0, len(fields), 28)]
    assert firsts == [0, 1, 2, 12, 13, 14, 15, 16]
    fields = decode(faulted(bb72, stim.Fault("tag_restart", 5),
                            tag_start=100).beats)
    firsts = [fields[i]["tag"] for i in range(0, len(fields), 28)]
    assert firsts == [100, 101, 102, 103, 104, 0, 1, 2]


def test_fault_tag_rapid(bb72):
    fields = decode(faulted(bb72, stim.Fault("tag_rapid", 2)).beats)
    burst = fields[56:84]
    assert [b["tag"] for b in burst] == list(range(2, 30))
    assert fields[84]["tag"] == 3


def test_fault_partial(bb72):
    fields = decode(faulted(bb72, stim.Fault("partial", 1, beat=10,
                                             count=4)).beats)
    round1 = [b for b in fields if b["tag"] == 1]
    assert len(round1) == 24
    present = {(b["type"], b["index"]) for b in round1}
    assert not {(0, 80), (0, 88), (0, 96), (0, 104)} & present
    assert {(0, 72), (1, 0), (1, 104)} <= present


def test_fault_all_clipped(bb72):
    stream = faulted(bb72, stim.Fault("all_clipped", 6))
    fields = decode(stream.beats)
    for b in fields:
        valid = min(8, 108 - b["index"])
        full = (1 << valid) - 1
        if b["tag"] == 6:
            assert b["clip"] == full
            assert all(abs(v) == 32767 for v in b["lanes"][:valid])
        else:
            assert b["clip"] == 0
    assert stream.truth[0]["clip"][6].all() and stream.truth[1]["clip"][6].all()


def test_fault_dup_beat(bb72):
    fields = decode(faulted(bb72, stim.Fault("dup_beat", 2, beat=20)).beats)
    same = [i for i in range(len(fields) - 1)
            if {k: v for k, v in fields[i].items() if k != "cycle"}
            == {k: v for k, v in fields[i + 1].items() if k != "cycle"}]
    assert len(same) == 1
    assert fields[same[0]]["tag"] == 2
    assert fields[same[0] + 1]["cycle"] == fields[same[0]]["cycle"] + 1


@pytest.mark.parametrize("name", ["malformed_type", "malformed_align",
                                  "malformed_range"])
def test_fault_malformed(bb72, name):
    fields = decode(faulted(bb72, stim.Fault(name, 4, beat=3, value=3)).beats)
    assert len(fields) == 8 * 28 + 1
    if name == "malformed_type":
        bad = [b for b in fields if b["type"] == 3]
    elif name == "malformed_align":
        bad = [b for b in fields if b["index"] % 8]
    else:
        bad = [b for b in fields if b["index"] >= 72 + 36]
    assert len(bad) == 1 and bad[0]["tag"] == 4


def test_every_fault_covered():
    tested = {"missing", "repeated", "late", "out_of_order", "corrupt_tag",
              "tag_jump", "tag_restart", "tag_rapid", "partial",
              "all_clipped", "dup_beat", "malformed_type", "malformed_align",
              "malformed_range"}
    assert tested == set(stim.FAULTS)


def test_stim_timing_and_file(bb72, build_dir):
    stream = stim.generate(bb72, 6, stim.SEEDS["timing"], beat_gap=1,
                           gap_prob=0.25, round_period=200,
                           faults=[stim.Fault("repeated", 1)])
    cycles = [b.cycle for b in stream.beats]
    assert all(b > a for a, b in zip(cycles, cycles[1:]))
    assert cycles[0] == 0
    assert any(b - a > 2 for a, b in zip(cycles[:27], cycles[1:28]))
    path = build_dir / "bb72_stim.txt"
    stim.write_stim_file(path, stream.beats)
    for line in path.read_text().splitlines():
        assert re.fullmatch(r"B \d+ [0-9a-f]{32} [0-9a-f]{12} [01]", line)
    assert stim.read_stim_file(path) == stream.beats
