# =============================================================================
# test_noise_read.py : host reads of the noise copy in use, wait bound
# =============================================================================
"""Drive tb_gkp_llr with beats at one per cycle, shaped as tol_ingest sends
them, while the host reads the copy those beats use.

Section 9.3 bounds the wait of such a read by the longest run of beats of
one type, ceil((N + M)/8) cycles (216 at the full size), because a round
takes each beat position once and the close of a round and the opening of
the next pass the LLR stage as items of their own. Every round below sends
all 216 X beats back to back, the worst order. Read data must equal the
host's view of the table (NoiseTable) and the LLRs the integer model.
"""

import numpy as np
import pytest

import test_gkp_llr as gl
import vsim

BUILD_NAME = "noise_read"
WAIT_BOUND = -(-gl.SAMPLES // gl.LANES)


@pytest.fixture(scope="module")
def binary():
    return vsim.build("tb_gkp_llr", gl.SOURCES, BUILD_NAME)


def ingest_rounds(scenario, rng, rounds, typ=0, copy=0):
    """Rounds of every beat of one type at one per cycle, each closed and
    the next opened by their own items."""
    beats = np.arange(gl.BEATS)
    for number in range(rounds):
        count = len(beats)
        scenario.items(np.full(count, gl.ITEM_BEAT), np.full(count, typ), np.full(count, copy),
                       beats, np.zeros(count), np.full(count, number % 24),
                       np.full(count, number), rng.integers(0, 1 << 16, size=(count, gl.LANES)))
        scenario.items(np.array([gl.ITEM_CLOSE, gl.ITEM_OPEN]), np.full(2, typ),
                       np.full(2, copy), np.zeros(2), np.zeros(2),
                       np.array([number % 24, (number + 1) % 24]),
                       np.array([number, number + 1]), np.zeros((2, gl.LANES)))


def loaded(name, seed):
    rng = np.random.default_rng(seed)
    scenario = gl.Scenario(name)
    for typ in range(2):
        for copy in range(2):
            scenario.load(typ, copy, gl.random_table(rng))
    scenario.sync()
    return scenario, rng


def read_waits(result):
    return int(result.log.split("read_waits")[1].split()[0])


@pytest.mark.parametrize("offset", [1, 2, 100, 215])
def test_single_read_wait(binary, offset):
    """One read of the copy in use, issued offset cycles into a run."""
    scenario, rng = loaded(f"noise_read_{offset}", 40 + offset)
    ingest_rounds(scenario, rng, 3)
    scenario.tab_idle(offset)
    scenario.read(0, 0, int(rng.integers(0, gl.WORDS)))
    result = gl.run_scenario(binary, scenario)
    gl.check_result(scenario, result)
    waited = read_waits(result)
    assert waited <= WAIT_BOUND, f"read waited {waited} cycles, bound {WAIT_BOUND}"
    if offset == 1:
        # issued with the first beat of a round, the read waits out the round
        assert waited >= WAIT_BOUND - 2, f"read waited only {waited} cycles"
