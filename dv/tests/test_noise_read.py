# =============================================================================
# test_noise_read.py : host reads of the noise copy in use, wait bound
# =============================================================================
"""Drive tb_gkp_llr with beats at one per cycle while the host reads the
noise copy those beats use.

Section 9.3 bounds the wait of such a read at ceil((N_MAX + M_MAX)/8)
cycles (216 at the full size) whatever the beats do, as long as fewer than
two beats have been held back since the item stream was last idle. A held
beat makes every item behind it one cycle late, at most two cycles. Read
data must equal the host's view of the table (NoiseTable), the LLRs the
integer model, and every item must be late by no more than two cycles.
"""

import numpy as np
import pytest

import test_gkp_llr as gl
import vsim

BUILD_NAME = "noise_read"
WAIT_BOUND = -(-gl.SAMPLES // gl.LANES)
DELAY_MAX = 2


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


def log_field(result, name):
    return int(result.log.split(f" {name} ")[1].split()[0])


def item_delays(result):
    return result.items[:, 7] - result.latency


@pytest.mark.parametrize("typ,offset", [(0, 1), (0, 2), (0, 100), (0, 215), (1, 217),
                                        (1, 300)])
def test_single_read_wait(binary, typ, offset):
    """One read of the copy in use, issued offset cycles into the stream."""
    scenario, rng = loaded(f"noise_read_{typ}_{offset}", 40 + offset)
    ingest_rounds(scenario, rng, 3)
    scenario.tab_idle(offset)
    scenario.read(typ, 0, int(rng.integers(0, gl.WORDS)))
    result = gl.run_scenario(binary, scenario)
    gl.check_result(scenario, result, DELAY_MAX)
    waited = int(result.waits[-1, 0])
    assert waited == log_field(result, "read_waits")
    assert waited <= WAIT_BOUND, f"read waited {waited} cycles, bound {WAIT_BOUND}"
    if offset in (1, 217):
        # issued with the first beat of a type's run, the read waits out the run
        assert waited >= WAIT_BOUND - 2, f"read waited only {waited} cycles"


def test_one_type_stream_wait(binary):
    """Rounds of X beats only, back to back: the read takes a held beat's slot."""
    scenario, rng = loaded("noise_read_one_type", 60)
    ingest_rounds(scenario, rng, 3, types=(0,))
    scenario.tab_idle(1)
    scenario.read(0, 0, 7)
    result = gl.run_scenario(binary, scenario)
    gl.check_result(scenario, result, DELAY_MAX)
    waited = int(result.waits[-1, 0])
    assert waited <= WAIT_BOUND, f"read waited {waited} cycles, bound {WAIT_BOUND}"
    assert waited >= WAIT_BOUND - 2, f"read waited only {waited} cycles"
    # one beat was held, so the items after it are one cycle late
    assert item_delays(result).max() == 1


def test_one_type_read_burst(binary):
    """Back-to-back reads through three rounds of X beats only."""
    scenario, rng = loaded("noise_read_burst", 61)
    ingest_rounds(scenario, rng, 3, types=(0,))
    scenario.tab_idle(1)
    for index in rng.integers(0, gl.WORDS, size=3):
        scenario.read(0, 0, int(index))
    result = gl.run_scenario(binary, scenario)
    gl.check_result(scenario, result, DELAY_MAX)
    waits = result.waits[-3:, 0]
    assert (waits <= WAIT_BOUND).all(), f"read waits {waits.tolist()}, bound {WAIT_BOUND}"
    assert item_delays(result).max() == DELAY_MAX


def test_delay_full(binary):
    """With two beats held and no idle cycle since, the next read waits for
    the end of the run of items and is taken within DELAY_MAX + 2 cycles of
    its last item. The read after it is bounded again."""
    scenario, rng = loaded("noise_read_delay_full", 62)
    ingest_rounds(scenario, rng, 4, types=(0,))
    scenario.item_idle(40)
    ingest_rounds(scenario, rng, 2, types=(0,))
    scenario.tab_idle(1)
    for index in rng.integers(0, gl.WORDS, size=4):
        scenario.read(0, 0, int(index))
    result = gl.run_scenario(binary, scenario)
    gl.check_result(scenario, result, DELAY_MAX)
    waits = result.waits[-4:]
    assert (waits[:2, 0] <= WAIT_BOUND).all(), f"read waits {waits[:, 0].tolist()}"
    assert waits[2, 0] > WAIT_BOUND, f"third read waited {waits[2, 0]} cycles"
    # the first run ends 40 idle cycles and 2 rounds before the last item
    run_end = log_field(result, "last_item") - 40 - 2 * gl.BEATS
    assert run_end < waits[2, 1] <= run_end + DELAY_MAX + 2, (
        f"third read taken in cycle {waits[2, 1]}, first run ends in cycle {run_end}")
    assert waits[3, 0] <= WAIT_BOUND, f"fourth read waited {waits[3, 0]} cycles"
