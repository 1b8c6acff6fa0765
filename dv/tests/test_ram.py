# =============================================================================
# test_ram.py : RAM wrappers against a flop reference
# =============================================================================
"""Run tb_ram, where each wrapper shape is compared with a flop reference.

The shapes cover flop arrays and macro tiles over columns and rows for both
wrappers. A shape passes with no mismatch and enough reads, held cycles and
same-address collisions for the comparison to mean something. The range
assertions are checked to start one edge after power-up.
"""

import re

import vsim

SOURCES = [
    vsim.RTL / "tol_ram_1r1w.sv",
    vsim.RTL / "tol_ram_1p.sv",
    vsim.TB / "tb_ram.sv",
]
SHAPES_1R1W = {(8, 16), (64, 101), (300, 40), (16, 300), (32, 138)}
SHAPES_1P = {(16, 32), (600, 520), (300, 20), (64, 100), (128, 60)}
COUNT_MIN = 1000

LINE_1R1W = re.compile(r"RESULT 1r1w (\d+)x(\d+) errors=(\d+) reads=(\d+) "
                       r"collisions=(\d+) holds=(\d+)")
LINE_1P = re.compile(r"RESULT 1p (\d+)x(\d+) errors=(\d+) reads=(\d+) "
                     r"writes=(\d+) holds=(\d+)")


def build():
    return vsim.build("tb_ram", SOURCES, "ram")


def test_ram_wrappers():
    code, log = vsim.run(build(), timeout=600)
    assert code == 0, log[-2000:]
    assert "RESULT done" in log, log[-2000:]
    assert "ERROR" not in log, log[-2000:]

    seen_1r1w = set()
    for match in LINE_1R1W.finditer(log):
        depth, width, errors, reads, collisions, holds = map(int, match.groups())
        seen_1r1w.add((depth, width))
        assert errors == 0, match.group(0)
        assert min(reads, holds) >= COUNT_MIN, match.group(0)
        assert collisions >= COUNT_MIN // 10, match.group(0)
    assert seen_1r1w == SHAPES_1R1W, log[-2000:]

    seen_1p = set()
    for match in LINE_1P.finditer(log):
        depth, width, errors, reads, writes, holds = map(int, match.groups())
        seen_1p.add((depth, width))
        assert errors == 0, match.group(0)
        assert min(reads, writes, holds) >= COUNT_MIN, match.group(0)
    assert seen_1p == SHAPES_1P, log[-2000:]


def test_ram_range_checks_after_first_edge():
    """Out-of-range accesses at the first edge pass, later ones are flagged."""
    binary = build()
    code, log = vsim.run(binary, ["early_range"], timeout=600)
    assert code == 0, log[-2000:]
    assert "RESULT done" in log and "ERROR" not in log, log[-2000:]
    assert "Assertion failed" not in log, log[-2000:]

    code, log = vsim.run(binary, ["late_range"], timeout=600, expect_failure=True)
    assert code != 0, log[-2000:]
    assert "a_rd_addr_range" in log or "a_addr_range" in log, log[-2000:]
