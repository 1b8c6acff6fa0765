# =============================================================================
# image.py : AXI table image, CRC and host register values
# =============================================================================
"""AXI4 write image of the compiled tables, its CRC and the host registers.

The host writes the tables of both engines through the 64-bit AXI4 port into
the shadow copy. A write is a tuple ``(byte_address, data64, strobe8)``. The
byte address holds the copy in bit 19 (0 shadow, 1 active), the type in
bit 18 (0 X, 1 Z), the table select in bits 17:15, the 64-bit word index in
bits 14:3 and the byte in bits 2:0. ``build_image`` writes, per type X then Z,
the row table, check map, group table, layer sequence, logical masks, noise
table and column table in ascending word order, every strobe set.

The word formats follow the table memory map of the shared package.

==============  =========================================================
Table           Word contents
==============  =========================================================
row (0)         entry (g, k) at words 2(g NCP + k) and 2(g NCP + k) + 1.
                Word 0 holds the physical check in [9:0] (0x3FF unused)
                and columns 0..3 at [16 + 11i + 10 : 16 + 11i]. Word 1
                holds columns 4..7 at the same positions. 0x7FF marks an
                unused lane.
check map (1)   entry j in bits [16(j%4) + 15 : 16(j%4)] of word j/4,
                position in [4:0] and group in [13:8]
group (2)       word g, row count in [5:0], slot count in [10:8]
layer (3)       entry i in bits [16(i%4) + 15 : 16(i%4)] of word i/4,
                round in [3:0] and group in [13:8], G W entries
mask (4)        mask k, qubits 64w .. 64w + 63 at word k MASK_WORDS + w,
                qubit 64w + b in bit b
noise (5)       entry s in bits [16(s%4) + 15 : 16(s%4)] of word s/4,
                c = pi / (2 sigma^2) as unsigned Q8.8, rounded to nearest
column (6)      data column q at words 2q and 2q + 1. Word 0 holds COUNT
                in [3:0] and checks 0..5 at [10i + 13 : 10i + 4], word 1
                checks 6 and 7 at [10(i-6) + 9 : 10(i-6)], every check of
                the column in ascending j. A column heavier than eight
                checks holds its first eight and COUNT 8.
==============  =========================================================

Every one of the G NCP row entries is written, unused positions included,
and every mask is written over all MASK_WORDS words, so no stale word of an
earlier table survives in the shadow copy.

The CRC (``crc_of``) is zlib CRC-32 over, per write in order, the four bytes
of the byte address (little-endian) followed by the eight data bytes
(little-endian), a byte whose strobe bit is clear counting as 0x00.

``register_values`` returns the AXI4-Lite writes that go with an image.

============  =========  ====================================================
Register      Address    Value
============  =========  ====================================================
CODE_N        0x020      [10:0] N
CODE_X        0x024      [9:0] M, [15:12] COLW, [21:16] G, [30:24] K
                         of the X table, COLW the largest column weight
                         (15 for any weight above 15)
CODE_Z        0x028      the same for the Z table
CFG_WINDOW    0x02C      [3:0] W, [11:8] C
CFG_COST      0x040      [15:0] iteration cycles (larger of the two
                         engines), [31:16] zero-iteration window cost
CRC_EXPECT    0x018      CRC of the image
============  =========  ====================================================

The zero-iteration window cost defaults to ``Params.ZERO_COST`` (256 cycles).

The text file read by the SystemVerilog testbench (``write_image_file``) has
one write per line, table writes first and register writes after them, in
the order they are to be issued. Fields are separated by one space and all
numbers are hexadecimal without a prefix.

======  ===================================  ================================
Tag     Fields                               Example
======  ===================================  ================================
T       byte address, data, strobe           ``T 00008 0fffffc090020000 ff``
R       register byte address, value         ``R 024 0c030048``
======  ===================================  ================================

A testbench reads a line with ``$fscanf(fd, "%s %h %h %h", ...)`` for T and
``$fscanf(fd, "%s %h %h", ...)`` for R, after peeking the tag.
"""

from __future__ import annotations

import math
import zlib

import numpy as np

from .compiler import CHECK_NONE, COLUMN_NONE

# =============================================================================
# Address map and field positions
# =============================================================================

TAB_COPY_BIT = 19
TAB_TYPE_BIT = 18
TAB_SEL_LSB = 15
TAB_INDEX_LSB = 3
TAB_INDEX_W = 12

TAB_ROW = 0
TAB_CMAP = 1
TAB_GROUP = 2
TAB_LAYER = 3
TAB_MASK = 4
TAB_NOISE = 5
TAB_COL = 6

ROW_CHECK_LSB = 0
ROW_COL_LSB = 16
ROW_COL_PITCH = 11
CMAP_POS_LSB = 0
CMAP_GROUP_LSB = 8
GRP_ROWS_LSB = 0
GRP_SLOTS_LSB = 8
LAY_ROUND_LSB = 0
LAY_GROUP_LSB = 8
COL_COUNT_LSB = 0
COL_CHECK_LSB = 4
COL_CHECK_PITCH = 10
COL_LOW_CHECKS = 6
COL_CHECKS_MAX = 8
CODE_COLW_LSB = 12
COLW_MAX = 15

REG_CRC_EXPECT = 0x018
REG_CODE_N = 0x020
REG_CODE_X = 0x024
REG_CODE_Z = 0x028
REG_CFG_WINDOW = 0x02C
REG_CFG_COST = 0x040

STROBE_ALL = 0xFF
MASK64 = (1 << 64) - 1


def table_address(ptype, select, word, copy=0) -> int:
    """Byte address of one 64-bit table word."""
    if not 0 <= word < (1 << TAB_INDEX_W):
        raise ValueError(f"table word {word} out of range")
    return ((copy << TAB_COPY_BIT) | (ptype << TAB_TYPE_BIT)
            | (select << TAB_SEL_LSB) | (word << TAB_INDEX_LSB))


def _pack16(entries):
    words = []
    for base in range(0, len(entries), 4):
        word = 0
        for lane, entry in enumerate(entries[base:base + 4]):
            word |= (int(entry) & 0xFFFF) << (16 * lane)
        words.append(word)
    return words


# =============================================================================
# Table words
# =============================================================================

def row_words(table, params=None):
    """Row table words, two per (group, position), unused positions too."""
    params = params or table.params
    words = []
    for g in range(table.g):
        for k in range(params.NCP):
            if k < len(table.groups[g]):
                check = table.groups[g][k]
                columns = list(table.columns[g][k])
            else:
                check = CHECK_NONE
                columns = [COLUMN_NONE] * 8
            columns += [COLUMN_NONE] * (8 - len(columns))
            low = check << ROW_CHECK_LSB
            high = 0
            for i in range(4):
                low |= columns[i] << (ROW_COL_LSB + ROW_COL_PITCH * i)
                high |= columns[4 + i] << (ROW_COL_LSB + ROW_COL_PITCH * i)
            words += [low, high]
    return words


def cmap_words(table):
    entries = [(int(table.check_pos[j]) << CMAP_POS_LSB)
               | (int(table.check_group[j]) << CMAP_GROUP_LSB)
               for j in range(table.m)]
    return _pack16(entries)


def group_words(table):
    return [(len(group) << GRP_ROWS_LSB) | (slots << GRP_SLOTS_LSB)
            for group, slots in zip(table.groups, table.slots)]


def layer_words(table):
    entries = [(t << LAY_ROUND_LSB) | (g << LAY_GROUP_LSB)
               for g, t in table.layers]
    return _pack16(entries)


def mask_words(table, params=None):
    """Logical mask words, MASK_WORDS per mask."""
    params = params or table.params
    words = []
    for mask in table.masks:
        padded = np.zeros(64 * params.MASK_WORDS, dtype=np.uint8)
        padded[:len(mask)] = mask
        for w in range(params.MASK_WORDS):
            bits = padded[64 * w:64 * w + 64]
            words.append(sum(int(bit) << b for b, bit in enumerate(bits)))
    return words


def column_words(table):
    """Column table words, two per data column q < N."""
    words = []
    for q in range(table.n):
        checks = [int(j) for j in np.flatnonzero(table.h[:, q])]
        checks = checks[:COL_CHECKS_MAX]
        low = len(checks) << COL_COUNT_LSB
        high = 0
        for i, j in enumerate(checks):
            if i < COL_LOW_CHECKS:
                low |= j << (COL_CHECK_LSB + COL_CHECK_PITCH * i)
            else:
                high |= j << (COL_CHECK_PITCH * (i - COL_LOW_CHECKS))
        words += [low, high]
    return words


def column_weight(table):
    """Largest column weight of H, as CODE_X/Z.COLW gives it."""
    return min(COLW_MAX, int(np.asarray(table.h).sum(axis=0).max(initial=0)))


def noise_codes(sigma) -> np.ndarray:
    """Q8.8 noise coefficients c = pi / (2 sigma^2), rounded to nearest."""
    sigma = np.asarray(sigma, dtype=float)
    codes = np.floor(math.pi / (2.0 * sigma ** 2) * 256.0 + 0.5)
    if np.any(codes < 0) or np.any(codes > 0xFFFF):
        raise ValueError("noise coefficient outside unsigned Q8.8")
    return codes.astype(np.int64)


def noise_words(sigma):
    return _pack16(noise_codes(sigma).tolist())


# =============================================================================
# Image and CRC
# =============================================================================

def table_writes(table, sigma, params=None, copy=0):
    """Writes of every table of one engine, in table and word order."""
    params = params or table.params
    if len(sigma) != table.n + table.m:
        raise ValueError("sigma needs one entry per data and ancilla sample")
    sections = [
        (TAB_ROW, row_words(table, params)),
        (TAB_CMAP, cmap_words(table)),
        (TAB_GROUP, group_words(table)),
        (TAB_LAYER, layer_words(table)),
        (TAB_MASK, mask_words(table, params)),
        (TAB_NOISE, noise_words(sigma)),
        (TAB_COL, column_words(table)),
    ]
    writes = []
    for select, words in sections:
        for index, data in enumerate(words):
            writes.append((table_address(table.ptype, select, index, copy),
                           data & MASK64, STROBE_ALL))
    return writes


def build_image(tables_x, tables_z, noise_x, noise_z, params=None):
    """Full image of both engines, X first, as (address, data, strobe)."""
    if tables_x.ptype != 0 or tables_z.ptype != 1:
        raise ValueError("tables passed in the wrong type order")
    if (tables_x.n, tables_x.w, tables_x.c) != (tables_z.n, tables_z.w,
                                                tables_z.c):
        raise ValueError("X and Z tables differ in N, W or C")
    params = params or tables_x.params
    return (table_writes(tables_x, noise_x, params)
            + table_writes(tables_z, noise_z, params))


def crc_of(writes) -> int:
    """CRC-32 of a write sequence, strobed-off bytes taken as zero."""
    crc = 0
    for address, data, strobe in writes:
        payload = bytearray((address & 0xFFFFFFFF).to_bytes(4, "little"))
        for byte in range(8):
            value = (data >> (8 * byte)) & 0xFF
            payload.append(value if (strobe >> byte) & 1 else 0)
        crc = zlib.crc32(bytes(payload), crc)
    return crc & 0xFFFFFFFF


def register_values(tables_x, tables_z, crc=None, zero_cost=None):
    """Register writes that go with an image, as (address, value)."""
    params = tables_x.params
    zero_cost = params.ZERO_COST if zero_cost is None else zero_cost
    cycles = max(tables_x.timing.cycles, tables_z.timing.cycles)
    if cycles > 0xFFFF or zero_cost > 0xFFFF:
        raise ValueError("cost field overflow")

    def code(table):
        return (table.m & 0x3FF) | (column_weight(table) << CODE_COLW_LSB) \
            | ((table.g & 0x3F) << 16) | ((table.k & 0x7F) << 24)

    values = [
        (REG_CODE_N, tables_x.n & 0x7FF),
        (REG_CODE_X, code(tables_x)),
        (REG_CODE_Z, code(tables_z)),
        (REG_CFG_WINDOW, (tables_x.w & 0xF) | ((tables_x.c & 0xF) << 8)),
        (REG_CFG_COST, cycles | (zero_cost << 16)),
    ]
    if crc is not None:
        values.append((REG_CRC_EXPECT, crc))
    return values


# =============================================================================
# Testbench file
# =============================================================================

def write_image_file(path, writes, registers=()):
    """Write T and R lines for the SystemVerilog testbench."""
    with open(path, "w") as handle:
        for address, data, strobe in writes:
            handle.write(f"T {address:05x} {data:016x} {strobe:02x}\n")
        for address, value in registers:
            handle.write(f"R {address:03x} {value:08x}\n")


def read_image_file(path):
    """Parse a testbench image file back into (writes, registers)."""
    writes, registers = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if fields and fields[0] == "T" and len(fields) == 4:
                writes.append(tuple(int(f, 16) for f in fields[1:]))
            elif fields and fields[0] == "R" and len(fields) == 3:
                registers.append(tuple(int(f, 16) for f in fields[1:]))
            else:
                raise ValueError(f"{path}:{number}: bad line {line!r}")
    return writes, registers
