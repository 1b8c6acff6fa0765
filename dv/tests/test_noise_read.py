# =============================================================================
# test_noise_read.py : host reads of the noise copy in use, wait bound
# =============================================================================
"""Drive tb_gkp_llr with beats at one per cycle while the host reads the
noise copy those beats use.

Section 9.3 bounds the wait of such a read by the longest run of beats of
one type, ceil((N + M)/8) cycles (216 at the full size), for rounds that
carry beats of both types in the digitizer's order. Every round below sends
all 216 X beats and then all 216 Z beats back to back, as the front end
passes them on. Read data must equal the host's view of the table
(NoiseTable) and the LLRs the integer model. A stream of one type only is
not bounded this way (a listed known issue).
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


def ingest_rounds(scenario, rng, rounds, types=(0, 1), copy=0):
    """Rounds of every beat of each type in turn at one per cycle. The next
    round opens with its first beat, as tol_ingest sends it."""
    beats = np.arange(gl.BEATS)
    count = len(beats)
    for number in range(rounds):
        for typ in types:
            scenario.items(np.full(count, gl.ITEM_BEAT), np.full(count, typ),
                           np.full(count, copy), beats, np.zeros(count),
                           np.full(count, number % 24), np.full(count, number),
                           rng.integers(0, 1 << 16, size=(count, gl.LANES)))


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


@pytest.mark.parametrize("typ,offset", [(0, 1), (0, 2), (0, 100), (0, 215), (1, 217),
                                        (1, 300)])
def test_single_read_wait(binary, typ, offset):
    """One read of the copy in use, issued offset cycles into the stream."""
    scenario, rng = loaded(f"noise_read_{typ}_{offset}", 40 + offset)
    ingest_rounds(scenario, rng, 3)
    scenario.tab_idle(offset)
    scenario.read(typ, 0, int(rng.integers(0, gl.WORDS)))
    result = gl.run_scenario(binary, scenario)
    gl.check_result(scenario, result)
    waited = read_waits(result)
    assert waited <= WAIT_BOUND, f"read waited {waited} cycles, bound {WAIT_BOUND}"
    if offset in (1, 217):
        # issued with the first beat of a type's run, the read waits out the run
        assert waited >= WAIT_BOUND - 2, f"read waited only {waited} cycles"


def test_one_type_stream_wait(binary):
    """Rounds of X beats only, back to back: the read waits past the bound."""
    scenario, rng = loaded("noise_read_one_type", 60)
    ingest_rounds(scenario, rng, 3, types=(0,))
    scenario.tab_idle(1)
    scenario.read(0, 0, 7)
    result = gl.run_scenario(binary, scenario)
    gl.check_result(scenario, result)
    waited = read_waits(result)
    assert waited <= WAIT_BOUND, f"read waited {waited} cycles, bound {WAIT_BOUND}"
