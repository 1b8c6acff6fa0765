# =============================================================================
# test_budget.py : restarts at the edge of the cycle budget
# =============================================================================
"""Restarts decided as close to the deadline as section 6.6 allows.

A window is decoded once with a far deadline to find the cycle of its first
restart decision, the iteration length I and the write phase P (from the
restart timeline that tb_engine logs). The same window is then decoded
again with deadlines around the edge given by the restart rule,

    now + 2 I + P + SETTLE <= D - TAIL,

so that the restart is refused one cycle before the edge and made at it.
Every window must equal the model with the design's iteration and restart
counts as the budget, every restart must be followed by an iteration of the
new run that begins by D - TAIL - I (the right side is constant here, so
that iteration always starts), and the last write must land within P of
D - TAIL as for any other iteration.
"""

from dataclasses import replace

import pytest

import test_engine as te
import vsim
from tolmodel import decoder
OFFSETS = (-2, -1, 0, 1, 2, 37)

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
    """Longest issue-to-last-write span, as tol_iterctl measures it."""
    longest = 0
    issued = None
    for kind, cycle in events:
        if kind == "I":
            issued = cycle
        elif kind == "W" and issued is not None:
            longest = max(longest, cycle - issued)
    return longest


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


def run_with_deadlines(case, deadlines):
    """Decode window 0 of the case once per deadline; returns the log lines."""
    table = te.table_of(case)
    window = te.window_set(case, table)[0]
    windows = [window] * len(deadlines)
    program, reads, readback = te.program_of(replace(case, windows=len(deadlines)), table,
                                             windows)
    lines = program.splitlines()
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
    code, output = vsim.run(te.binary(case.ptype), [f"program={program_path}",
                                                    f"log={log_path}",
                                                    f"max_cycles={watchdog}"], timeout=1800)
    (te.OUT / f"{name}.out").write_text(output)
    assert code == 0, f"tb_engine failed ({code}):\n{output[-3000:]}"
    assert "%Error" not in output and "Assertion failed" not in output, output[-3000:]
    log = [line.split() for line in log_path.read_text().splitlines()]
    assert log and log[-1][0] == "END", "log not closed"
    return table, window, log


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
            elif after[0] + iteration > limit:
                errors.append(f"{where}: restarted run begins at {after[0]}, "
                              f"{after[0] + iteration - limit} cycles past the limit")
        writes = [cycle for kind, cycle in events if kind == "W"]
        if writes and writes[-1] > limit + write:
            errors.append(f"{where}: last write at {writes[-1]}, "
                          f"{writes[-1] - limit - write} cycles after limit + P")
        print(f"{where}: deadline {deadline} iterations {iterations} restarts {restarts} "
              f"limited {limited} done {finish - start}")
    assert not errors, "\n".join(errors)
