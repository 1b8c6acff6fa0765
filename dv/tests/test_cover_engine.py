# =============================================================================
# test_cover_engine.py : engine windows for rare iteration-control cases
# =============================================================================
"""Engine windows that reach iteration-control cases the other engine cases
leave out, each compared with ``tolmodel.decoder`` as ``test_engine`` does.
"""

import pytest

import test_engine as engine

# =============================================================================
# Cases
# =============================================================================
# A cap of 0 starts no iteration, so the window commits the priors' hard
# decisions without a credited state. A cap of 255 with one restart runs 510
# iterations, past the 8-bit iteration count, which saturates at 255. Flooding
# with a cap of 1 credits only the priors state of each run, and a later
# restart changes those priors, so the best state is read from the
# best-decision bit.
CASES = [
    engine.Case("cover_cap_zero", sigma=0.30, cap=0, windows=2, seed=31),
    engine.Case("cover_iterations_saturate", sigma=0.45, cap=255, restarts=1, windows=1,
                seed=101),
    engine.Case("cover_flooding_prior_best", flooding=True, sigma=0.35, cap=1, restarts=3,
                windows=3, seed=200),
]

# Listed known issues: the case stays in and is reported, but does not fail CI.
KNOWN_ISSUES = {}



# cycles per iteration at most, to size the cycle watchdog of the long case
ITERATION_CYCLES = 200


def run_case(case, watchdog, tables_extra=()):
    """Run a case, with tables_extra placed after its table writes; return its log."""
    table = engine.table_of(case)
    windows = engine.window_set(case, table)
    program, reads, _ = engine.program_of(case, table, windows)
    if tables_extra:
        program = program.replace("\nA 1\n", "\n" + "\n".join(tables_extra) + "\nA 1\n", 1)
    engine.OUT.mkdir(parents=True, exist_ok=True)
    program_path = engine.OUT / f"{case.name}.prog"
    log_path = engine.OUT / f"{case.name}.log"
    program_path.write_text(program)
    code, output = engine.vsim.run(engine.binary(case.ptype),
                                   [f"program={program_path}", f"log={log_path}",
                                    f"max_cycles={watchdog}"], timeout=1800)
    (engine.OUT / f"{case.name}.out").write_text(output)
    assert code == 0, f"tb_engine failed ({code}):\n{output[-3000:]}"
    assert "%Error" not in output and "Assertion failed" not in output, output[-3000:]
    lines = [line.split() for line in log_path.read_text().splitlines()]
    assert lines and lines[-1][0] == "END", "log not closed"
    return table, windows, reads, lines


def best_from_earlier_priors(result):
    """True when the best state is the priors state of a run before the last."""
    first = result.counts.index(min(result.counts))
    for number, run in enumerate(result.runs):
        if first < run["iterations"]:
            return first == 0 and number < len(result.runs) - 1
        first -= run["iterations"]
    return False


@pytest.mark.parametrize("case", [engine.marked(case, KNOWN_ISSUES) for case in CASES])
def test_cover_engine(case):
    expected = [engine.expected_of(case, engine.table_of(case), prior, det)
                for prior, det in engine.window_set(case, engine.table_of(case))]
    iterations = max(result.iterations for result in expected)

    # the stimulus must reach the case before the design is asked
    if case.cap == 0:
        assert all(result.iterations == 0 and result.best_count is None for result in expected)
    if case.cap == 255:
        assert iterations > 255 and all(result.restarts == 1 for result in expected)
    if case.flooding:
        assert any(not result.converged and best_from_earlier_priors(result)
                   for result in expected)

    watchdog = 20_000 * len(expected) + ITERATION_CYCLES * iterations
    table, windows, reads, lines = run_case(case, watchdog)
    done = [line for line in lines if line[0] == "D"]
    bits = [int(line[1], 16) for line in lines if line[0] == "B"]
    assert len(done) == len(windows), "one done per window"
    assert len(bits) == sum(len(r) for r in reads), "one answer per readout request"

    def expect(index, record):
        return expected[index]

    labels = [f"window {k}" for k in range(len(windows))]
    errors = engine.compare_windows(table, engine.length_of(case), labels, reads, done, bits,
                                    expect)
    records = engine.records_of(done)
    if case.cap == 255:
        assert all(record.iterations == 255 for record in records), records
    assert not errors, "\n".join(errors[:20])


# =============================================================================
# Group table byte strobes
# =============================================================================
# A group word holds the row count in byte 0 and the slot count in byte 1.
# Each byte is written only with its strobe (section 9.3 of the interface
# specification), so a write with one strobe keeps the other field.
def test_cover_group_strobes():
    case = engine.Case("cover_group_strobes", sigma=0.25, windows=1, seed=33)
    table = engine.table_of(case)
    words = engine.image.group_words(table)
    stored = engine.STORED[engine.TAB_GROUP]
    junk = (1 << 64) - 1
    extra = []
    expected = []
    for index, strobe in ((0, 0x02), (1, 0x01)):
        mask = sum(0xFF << (8 * byte) for byte in range(8) if strobe >> byte & 1)
        extra.append(f"T {engine.TAB_GROUP} {index} 1 {junk:016x} {strobe:02x}")
        extra.append(f"Q {engine.TAB_GROUP} {index} 1")
        expected.append(((words[index] & ~mask) | (junk & mask)) & stored)
        extra.append(f"T {engine.TAB_GROUP} {index} 1 {words[index]:016x} ff")
        extra.append(f"Q {engine.TAB_GROUP} {index} 1")
        expected.append(words[index] & stored)
    assert expected[0] != expected[1] and expected[2] != expected[3]

    table, windows, reads, lines = run_case(case, 40_000, extra)
    values = [int(line[1], 16) for line in lines if line[0] == "V"]
    assert values == expected, [f"{value:x}" for value in values]

    # the restored table decodes as the model does
    done = [line for line in lines if line[0] == "D"]
    bits = [int(line[1], 16) for line in lines if line[0] == "B"]
    expected_windows = [engine.expected_of(case, table, prior, det) for prior, det in windows]
    errors = engine.compare_windows(table, engine.length_of(case), ["window 0"], reads, done,
                                    bits, lambda index, record: expected_windows[index])
    assert not errors, "\n".join(errors)
