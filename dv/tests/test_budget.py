# =============================================================================
# test_budget.py : iterations and restarts at the edge of the cycle budget
# =============================================================================
"""Iterations and restarts decided as close to the deadline as section 6.6
allows.

An iteration is admitted exactly at the edge of the iteration rule,
now + I + P = D - T, with P the write phase that tol_iterctl has measured,
from the cycle in which an iteration's last slot is accepted, and T the tail
of the window (TAIL, and for a final window 2 ceil(N/64) words for each round
it commits beyond C). It must accept its last slot in cycle D - T - P and
land its last write in cycle D - T. The next iteration must be refused, and
with the deadline one cycle earlier the same iteration must be refused.

A window is decoded once with a far deadline to find the cycle of its first
restart decision, the iteration length I and the write phase P (from the
restart timeline that tb_engine logs). The same window is then decoded
again with deadlines around the edge given by the restart rule,

    now + 2 I + 2 P + SETTLE <= D - TAIL,

so that the restart is refused one cycle before the edge and made at it.
Every window must equal the model with the design's iteration and restart
counts as the budget, every restart must be followed by an iteration of the
new run that begins by D - TAIL - I - P (the right side is constant here,
so that iteration always starts), and the last write must land by D - TAIL
as for any other iteration.

Post-processing is decided at the same kind of edge, now + L_osd = D - TAIL
(section 6.7), in windows whose OSD runs correct and fail. It must be
refused one cycle before the edge and run at it, end with its last best-bit
write and the window's done by D - TAIL, and give the model's OSD result and
readout.
"""

from dataclasses import replace

import pytest

import test_engine as te
import vsim
from tolmodel import decoder
from tolmodel import image
from tolmodel import osd

OFFSETS = (-2, -1, 0, 1, 2, 37)
OSD_OFFSETS = (-1, 0, 1)

CASES = {
    "cap": te.Case("budget_restart_cap", sigma=0.42, cap=3, restarts=1, windows=1, seed=31),
    "osc": te.Case("budget_restart_osc", sigma=0.42, cap=12, restarts=2, osc=2, windows=1,
                   seed=32),
    "flooding": te.Case("budget_restart_flooding", flooding=True, sigma=0.42, cap=4,
                        restarts=1, windows=1, seed=33),
}


def timelines(lines):
    """Per window: the D record and the P events logged during it."""
    windows = []
    events = []
    for line in lines:
        if line[0] == "P":
            events.append((line[1], int(line[2])))
        elif line[0] == "D":
            windows.append(([int(v) for v in line[1:]], events))
            events = []
    return windows


def write_phase(events):
    """Longest span from the acceptance of an iteration's last slot to its
    last write, the write phase P of section 6.6."""
    longest = 0
    accepted = None
    for kind, cycle in events:
        if kind == "A":
            accepted = cycle
        elif kind == "W" and accepted is not None:
            longest = max(longest, cycle - accepted)
    return longest


def design_phases(lines):
    """The write phase P that tol_iterctl held at the end of every window."""
    return [int(line[1]) for line in lines if line[0] == "L"]


def design_budget(iterations, restarts):
    """The model's budget from the design's counts: the design's restarts
    are allowed, later ones refused, and iterations up to its count.

    A count alone cannot say that a restart was refused while a plain
    iteration still fitted, which the restart rule makes common.
    """
    made = []

    def allowed(done, restart):
        if restart:
            if len(made) < restarts:
                made.append(done)
                return True
            return False
        return done < iterations

    return allowed


def run_with_deadlines(case, deadlines, post=False):
    """Decode window 0 of the case once per deadline; returns the log lines.
    With post set, CFG_ALGO.OSD is set and the column table is loaded."""
    table, window, log, _ = run_window(case, deadlines, post)
    return table, window, log


def run_window(case, deadlines, post=False):
    """run_with_deadlines, also returning the readout requests of each run."""
    table = te.table_of(case)
    window = te.window_set(case, table)[0]
    windows = [window] * len(deadlines)
    program, reads, readback = te.program_of(replace(case, windows=len(deadlines)), table,
                                             windows)
    lines = program.splitlines()
    if post:
        at = lines.index("A 1")
        lines[at:at] = [f"T {image.TAB_COL} {index} 1 {word:016x} ff"
                        for index, word in enumerate(image.column_words(table))]
    starts = [i for i, line in enumerate(lines) if line.startswith("S ")]
    assert len(starts) == len(deadlines)
    for i, deadline in zip(starts, deadlines):
        length = lines[i].split()[1]
        lines[i] = f"S {length} {deadline} {deadline} 0"
    te.OUT.mkdir(parents=True, exist_ok=True)
    name = f"{case.name}_{len(deadlines)}"
    program_path = te.OUT / f"{name}.prog"
    log_path = te.OUT / f"{name}.log"
    program_path.write_text("\n".join(lines) + "\n")
    watchdog = 20_000 + 20_000 * len(deadlines)
    options = [f"program={program_path}", f"log={log_path}", f"max_cycles={watchdog}"]
    if post:
        options.append("osd=1")
    code, output = vsim.run(te.binary(case.ptype), options, timeout=1800)
    (te.OUT / f"{name}.out").write_text(output)
    assert code == 0, f"tb_engine failed ({code}):\n{output[-3000:]}"
    assert "%Error" not in output and "Assertion failed" not in output, output[-3000:]
    log = [line.split() for line in log_path.read_text().splitlines()]
    assert log and log[-1][0] == "END", "log not closed"
    return table, window, log, reads


# =============================================================================
# An iteration at the edge of the budget
# =============================================================================
# The third iteration begins exactly at D - T - I - P. No window converges
# within the cap, so without the budget it would run a fourth. The final
# window has 9 rounds, so it commits 3 rounds beyond C and its tail is
# longer than TAIL.
EDGE_ITERATION = 2
EDGE_CASES = {
    "layered": te.Case("budget_iter_layered", sigma=0.42, cap=4, windows=1, seed=34),
    "flooding": te.Case("budget_iter_flooding", flooding=True, sigma=0.42, cap=4, windows=1,
                        seed=35),
    "final": te.Case("budget_iter_final", sigma=0.42, cap=4, windows=1, length=9, seed=36),
}


def window_tail(case, table):
    """T of section 6.6 for the case's window, from the model."""
    length = te.length_of(case)
    step = max(1, case.w // 2)
    commit = length if length < case.w else step
    return decoder.window_tail(te.TAIL_COST, table.n, commit, step)


@pytest.mark.parametrize("name", list(EDGE_CASES))
def test_iteration_at_budget_edge(name):
    # The far window ahead of each run measures I and P, so the edge windows
    # run with the same values as the second far window here.
    case = EDGE_CASES[name]
    table, window, log = run_with_deadlines(case, [te.FAR, te.FAR])
    _, (record, events) = timelines(log)
    start, iteration = record[0], record[7]
    measured = design_phases(log)[-1]
    tail = window_tail(case, table)
    begins = [cycle for kind, cycle in events if kind == "B"]
    assert len(begins) > EDGE_ITERATION + 1, f"far window ran {len(begins)} iterations"
    deadline = (begins[EDGE_ITERATION] - start + decoder.iteration_room(iteration, measured)
                + tail)

    table, window, log = run_with_deadlines(case, [te.FAR, deadline, deadline - 1])
    _, (record, events), (early_record, early_events) = timelines(log)
    phase = design_phases(log)[-2]
    start, finish, iterations, restarts, converged, limited = record[:6]
    limit = start + deadline - tail
    where = f"{name} iteration {EDGE_ITERATION} at the edge"
    begins = [cycle for kind, cycle in events if kind == "B"]
    accepted = [cycle for kind, cycle in events if kind == "A"]
    writes = [cycle for kind, cycle in events if kind == "W"]
    errors = []

    def check_model(where, iterations, restarts, converged, limited):
        result = te.expected_of(case, table, *window, iterations)
        got = (min(result.iterations, 255), result.restarts, int(result.converged),
               int(result.budget_limited))
        if (iterations, restarts, converged, limited) != got:
            errors.append(f"{where}: iterations {iterations} restarts {restarts} converged "
                          f"{converged} limited {limited}, model {got}")


    # admitted at the edge, the next one refused
    if phase != measured:
        errors.append(f"{where}: P {phase} at the edge, {measured} in the far window")
    if len(begins) != EDGE_ITERATION + 1 or begins[-1] + iteration + phase != limit:
        errors.append(f"{where}: begins {begins}, expected {EDGE_ITERATION + 1} with the "
                      f"last at D - T - I - P = {limit - iteration - phase}")
    if iterations != EDGE_ITERATION + 1 or not limited or converged:
        errors.append(f"{where}: iterations {iterations} converged {converged} limited "
                      f"{limited}, expected {EDGE_ITERATION + 1} and budget-limited")

    # last slot at D - T - P and last write exactly at D - T
    if not accepted or accepted[-1] != limit - phase:
        errors.append(f"{where}: last slot accepted at {accepted[-1:]}, D - T - P = "
                      f"{limit - phase}")
    if phase != write_phase(events):
        errors.append(f"{where}: tol_iterctl holds P = {phase}, the spans of the log give "
                      f"{write_phase(events)}")
    if not writes or writes[-1] != limit:
        errors.append(f"{where}: last write at {writes[-1:]}, "
                      f"{writes[-1] - limit if writes else None:+} cycles from "
                      f"D - T = {limit}")

    # same result as the model with the design's count
    check_model(where, iterations, restarts, converged, limited)
    print(f"{where}: I {iteration} P {phase} T {tail} D - T {limit} begins {begins} last "
          f"slot {accepted[-1:]} last write {writes[-1:]} done {finish}")

    # one cycle earlier the same iteration is refused
    where = f"{name} iteration {EDGE_ITERATION} one cycle before the edge"
    start, finish, iterations, restarts, converged, limited = early_record[:6]
    limit = start + deadline - 1 - tail
    begins = [cycle for kind, cycle in early_events if kind == "B"]
    writes = [cycle for kind, cycle in early_events if kind == "W"]
    if design_phases(log)[-1] != measured:
        errors.append(f"{where}: P {design_phases(log)[-1]}, {measured} in the far window")
    if len(begins) != EDGE_ITERATION or iterations != EDGE_ITERATION or not limited \
            or converged:
        errors.append(f"{where}: begins {begins}, iterations {iterations} converged "
                      f"{converged} limited {limited}, expected {EDGE_ITERATION} and "
                      f"budget-limited")
    if writes and writes[-1] > limit:
        errors.append(f"{where}: last write at {writes[-1]}, {writes[-1] - limit} cycles "
                      f"after D - T = {limit}")
    check_model(where, iterations, restarts, converged, limited)
    print(f"{where}: D - T {limit} begins {begins} last write {writes[-1:]} done {finish}")
    assert not errors, "\n".join(errors)


@pytest.mark.parametrize("name", list(CASES))
def test_restart_at_budget_edge(name):
    case = CASES[name]
    table, window, log = run_with_deadlines(case, [te.FAR])
    (record, events), = timelines(log)
    start = record[0]
    decisions = [cycle for kind, cycle in events if kind == "R"]
    assert decisions, "the far-deadline run made no restart"
    iteration = record[7]
    write = write_phase(events)
    assert write > 0, "no write phase measured"
    edge = decisions[0] - start + decoder.restart_room(iteration, write) + te.TAIL_COST

    deadlines = [edge + offset for offset in OFFSETS]
    table, window, log = run_with_deadlines(case, deadlines)
    runs = timelines(log)
    assert len(runs) == len(deadlines), "one record per window"
    errors = []
    for offset, deadline, (record, events) in zip(OFFSETS, deadlines, runs):
        start, finish, iterations, restarts, converged, limited = record[:6]
        limit = start + deadline - te.TAIL_COST
        where = f"{name} deadline edge{offset:+d}"

        # the rule decides the first restart exactly at the edge
        refused = [cycle for kind, cycle in events if kind == "N"]
        if offset < 0 and (restarts != 0 or not refused):
            errors.append(f"{where}: restart made {restarts} times, refusals {refused}")
        if offset >= 0 and restarts == 0:
            errors.append(f"{where}: restart refused at cycle {refused}")

        # same result as the model with the design's budget decisions
        budget = design_budget(iterations, restarts) if limited else None
        result = te.expected_of(case, table, *window, budget)
        got = (min(result.iterations, 255), result.restarts, int(result.converged),
               int(result.budget_limited))
        if (iterations, restarts, converged, limited) != got:
            errors.append(f"{where}: iterations {iterations} restarts {restarts} converged "
                          f"{converged} limited {limited}, model {got}")

        # the first iteration of a restarted run fits, and every write lands in time
        fixes = [cycle for kind, cycle in events if kind == "X"]
        begins = [cycle for kind, cycle in events if kind == "B"]
        for fix in fixes:
            after = [cycle for cycle in begins if cycle > fix]
            if not after:
                errors.append(f"{where}: no iteration after the restart at {fix}")
            elif after[0] + iteration + write > limit:
                errors.append(f"{where}: restarted run begins at {after[0]}, "
                              f"{after[0] + iteration + write - limit} cycles past the "
                              f"limit less P")
        writes = [cycle for kind, cycle in events if kind == "W"]
        if writes and writes[-1] > limit:
            errors.append(f"{where}: last write at {writes[-1]}, "
                          f"{writes[-1] - limit} cycles after the limit")
        print(f"{where}: deadline {deadline} iterations {iterations} restarts {restarts} "
              f"limited {limited} done {finish - start}")
    assert not errors, "\n".join(errors)


# =============================================================================
# Post-processing at the edge of the budget
# =============================================================================
# One run corrects with a best-bit write, and one reads a full cluster of
# OSD_VARS variables and finds it inconsistent, the longest engine run found.
OSD_CASES = {
    "corrected": te.Case("budget_osd_corrected", sigma=0.20, cap=1, windows=1, seed=8),
    "inconsistent": te.Case("budget_osd_inconsistent", sigma=0.28, cap=2, windows=1, seed=3),
}


def osd_flags(log):
    """The O line of every window, as (satisfied, corrected, failed, reason)."""
    return [tuple(int(v) for v in line[1:]) for line in log if line[0] == "O"]


def expected_osd(case, table, window, fits):
    """The model's window with its post-processing, or with OSD refused."""
    prior, det = window
    length = te.length_of(case)
    graph = decoder.WindowGraph(decoder.engine_table_from_compiled(table), length)
    config = decoder.DecodeConfig(sum_product=case.sum_product, flooding=case.flooding,
                                  alpha=case.alpha, beta=case.beta, cap=case.cap,
                                  restarts=case.restarts, osc=case.osc, osd=True)
    result = decoder.decode(graph, prior, det, config)
    commit = length if length < case.w else case.w // 2
    osd.post_process(graph, result, det, commit, osd.columns_of_h(table.h), fits=fits)
    return result


@pytest.mark.parametrize("name", list(OSD_CASES))
def test_osd_at_budget_edge(name):
    # Every run starts with a window at a far deadline, so that P is measured
    # and the edge windows run the same iterations as the second window here.
    case = OSD_CASES[name]
    table, window, log = run_with_deadlines(case, [te.FAR, te.FAR], post=True)
    _, (record, events) = timelines(log)
    start, iteration = record[0], record[7]
    decisions = [cycle for kind, cycle in events if kind == "O"]
    assert decisions, "the far-deadline run did not post-process"
    write = write_phase(events)
    assert write > 0, "no write phase measured"
    length = decoder.osd_length(iteration, write)
    edge = decisions[0] - start + length + te.TAIL_COST

    deadlines = [edge + offset for offset in OSD_OFFSETS]
    table, window, log, reads = run_window(case, [te.FAR] + deadlines, post=True)
    runs = timelines(log)[1:]
    flags = osd_flags(log)[1:]
    assert len(runs) == len(deadlines) == len(flags), "one record per window"
    errors = []
    for offset, deadline, (record, events), flag in zip(OSD_OFFSETS, deadlines, runs, flags):
        start, finish, iterations, restarts, converged, limited = record[:6]
        limit = start + deadline - te.TAIL_COST
        where = f"{name} deadline edge{offset:+d}"
        decided = [cycle for kind, cycle in events if kind == "O"]
        writes = [cycle for kind, cycle in events if kind == "Y"]
        handed = [cycle for kind, cycle in events if kind == "S"]
        ended = [cycle for kind, cycle in events if kind == "E"]

        # decided exactly at the edge, and done by the limit
        if offset < 0 and (decided or not limited):
            errors.append(f"{where}: OSD started at {decided}, limited {limited}")
        if offset >= 0:
            if len(decided) != 1:
                errors.append(f"{where}: OSD started at {decided}")
            elif decided[0] + length > limit:
                errors.append(f"{where}: OSD started at {decided[0]}, "
                              f"{decided[0] + length - limit} cycles past the fit test")
            if writes and writes[-1] > limit:
                errors.append(f"{where}: last best-bit write at {writes[-1]}, "
                              f"{writes[-1] - limit} cycles after the limit")
            if finish > limit:
                errors.append(f"{where}: window done at {finish}, "
                              f"{finish - limit} cycles after the limit")

            # outside tol_osd the run takes at most I + P + S
            if decided and handed and ended:
                around = finish - decided[0] - (ended[0] - handed[0])
                if around > iteration + write + decoder.OSD_SETTLE:
                    errors.append(f"{where}: {around} cycles outside tol_osd, above "
                                  f"I + P + S = {iteration + write + decoder.OSD_SETTLE}")
                print(f"{where}: {around} cycles outside tol_osd, "
                      f"{ended[0] - handed[0]} in it")

        # same result and readout as the model
        result = expected_osd(case, table, window, fits=offset >= 0)
        want = tuple(int(v) for v in (result.osd.satisfied, result.osd.corrected,
                                      result.osd.failed, result.osd.reason))
        if flag != want:
            errors.append(f"{where}: OSD flags {flag}, model {want}")
        print(f"{where}: deadline {deadline} OSD flags {flag} limited {limited} "
              f"decision {decided} last best-bit write {writes[-1] if writes else None} "
              f"done {finish} limit {limit}")
    done = [line for line in log if line[0] == "D"]
    bits = [int(line[1], 16) for line in log if line[0] == "B"]
    labels = [f"{name} far deadline"] + [f"{name} deadline edge{offset:+d}"
                                         for offset in OSD_OFFSETS]
    errors += te.compare_windows(
        table, te.length_of(case), labels, reads, done, bits,
        lambda index, _: expected_osd(case, table, window,
                                      fits=index == 0 or OSD_OFFSETS[index - 1] >= 0))
    assert not errors, "\n".join(errors)
