# =============================================================================
# test_osd.py : tol_osd unit tests against the model's OSD core
# =============================================================================
"""Drive tb_osd with windows of the gross code and of random codes.

Every window is a real one: detectors come from a hidden assignment, so the
unsatisfied checks of the sweep are those of an error pattern, and the
decisions and reliabilities are chosen per case. The expected result comes
from ``tolmodel.osd.osd_core``. Every corrected run is checked with galois
twice: the model's cluster system holds the design's flips, and every check
of the committed rounds is satisfied by the decisions after the design's
best-bit writes.
"""

import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import galois
import numpy as np
import pytest

import vsim

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tolmodel import codes, compiler, osd  # noqa: E402

BUILD_NAME = "osd"
OUT = vsim.out_dir(BUILD_NAME)
GF2 = galois.GF(2)

DATA, MEAS = osd.DATA, osd.MEAS
NCP = 32
ROW_COLS = 8
COLUMN_NONE = 0x7FF
CHECK_NONE = 0x3FF
BEST_BIT = 30                 # post_word_t: det, epoch, best, copy1, copy0, prior
WORD_BITS = 34
RD_LATENCY = 6                # posterior read latency of the cost runs
REL_MAX = 511


# =============================================================================
# Codes as the unit sees them
# =============================================================================

@dataclass
class Code:
    """Row table, check map, column table and layer order of one type."""

    name: str
    n: int
    m: int
    rows: list            # j -> data columns, row-table order
    lanes: list           # j -> the eight row-table lanes
    columns: list         # q -> checks, ascending j
    place: list           # j -> (group, position)
    groups: list          # g -> checks by position
    layers: list          # (group, round) in sweep order
    h: np.ndarray = None


def gross_code(ptype=0):
    table = compiler.compile_table(codes.get("gross"), ptype)
    rows, lanes, place = [()] * table.m, [()] * table.m, [None] * table.m
    for g, checks in enumerate(table.groups):
        data_lanes = 2 * (table.slots[g] - 1)
        for k, j in enumerate(checks):
            compiled = [int(c) for c in table.columns[g][k]]
            rows[j] = tuple(c for c in compiled[:data_lanes] if c != COLUMN_NONE)
            lanes[j] = tuple(compiled[:data_lanes]) + (COLUMN_NONE,) * (ROW_COLS - data_lanes)
            place[j] = (g, k)
    return Code("gross", table.n, table.m, rows, lanes, osd.columns_of_h(table.h), place,
                [list(map(int, c)) for c in table.groups],
                [(int(g), int(t)) for g, t in table.layers], table.h)


def random_code(seed, n, m, row_weight, column_weight, w=12):
    """Random H with the given largest weights, rows placed in groups of NCP."""
    rng = np.random.default_rng(seed)
    for _ in range(1000):
        h = np.zeros((m, n), dtype=np.uint8)
        for q in range(n):
            room = np.flatnonzero(h.sum(axis=1) < row_weight)
            if len(room) < column_weight:
                break
            h[rng.choice(room, column_weight, replace=False), q] = 1
        else:
            if h.sum(axis=1).min() > 0:
                break
    else:
        raise RuntimeError("no random code found")
    order = rng.permutation(m)
    groups = [list(map(int, order[i:i + NCP])) for i in range(0, m, NCP)]
    place = [None] * m
    for g, checks in enumerate(groups):
        for k, j in enumerate(checks):
            place[j] = (g, k)
    rows = []
    for j in range(m):
        cols = list(map(int, np.flatnonzero(h[j])))
        rng.shuffle(cols)
        rows.append(tuple(cols))
    lanes = [row + (COLUMN_NONE,) * (ROW_COLS - len(row)) for row in rows]
    layers = [(g, t) for t in range(w) for g in rng.permutation(len(groups)).tolist()]
    return Code(f"random{seed}", n, m, rows, lanes, osd.columns_of_h(h), place, groups,
                layers, h)


# =============================================================================
# Windows
# =============================================================================

def variables_of(code, length):
    return ([(DATA, t, q) for t in range(length) for q in range(code.n)]
            + [(MEAS, t, j) for t in range(length) for j in range(code.m)])


@dataclass
class Window:
    """Decisions, reliabilities and detectors of one window of one type."""

    code: Code
    length: int
    commit: int
    hd: dict
    rel: dict
    det: dict
    words: dict = field(default_factory=dict)

    def parity(self, check, decisions=None):
        decisions = decisions or self.hd
        return sum(decisions[v] for v in osd.check_variables(check, self.code.rows)) & 1

    def unsatisfied(self, check, decisions=None):
        return self.det[check] ^ self.parity(check, decisions)

    def sweep(self):
        """Layers in sweep order with their valid and unsatisfied position masks."""
        out = []
        for g, t in self.code.layers:
            if t >= self.length:
                continue
            valid = unsat = 0
            for k, j in enumerate(self.code.groups[g]):
                valid |= 1 << k
                unsat |= self.unsatisfied((j, t)) << k
            out.append((g, t, valid, unsat))
        return out

    def seeds(self):
        return [(self.code.groups[g][k], t) for g, t, _, unsat in self.sweep()
                for k in range(NCP) if (unsat >> k) & 1 and t < self.commit]

    def expected(self, limits=None):
        """Model result at the list sizes (variables, checks) of the build."""
        variables, checks = limits or (osd.OSD_VARS, osd.OSD_CHECKS)
        return osd.osd_core(self.seeds(), self.rel, self.code.rows, self.code.columns,
                            self.commit, decisions=self.hd, osd_vars=variables,
                            osd_checks=checks)


def make_window(code, length, commit, errors, rng, rel=None, low_errors=True):
    """Window whose sweep finds the syndrome of errors (a set of variables).

    rel is a callable variable -> reliability, random by default, and the
    variables in error get low reliabilities when low_errors is set.
    """
    names = variables_of(code, length)
    hd = {v: rng.randint(0, 1) for v in names}
    truth = {v: hd[v] ^ (v in errors) for v in names}
    det = {}
    for t in range(length):
        for j in range(code.m):
            det[(j, t)] = sum(truth[v] for v in osd.check_variables((j, t), code.rows)) & 1
    if rel is None:
        def rel(v):
            if low_errors and v in errors:
                return rng.randint(0, 40)
            return rng.randint(0, REL_MAX)
    window = Window(code, length, commit, hd, {v: int(rel(v)) for v in names}, det)
    for v in names:
        word = rng.getrandbits(WORD_BITS) & ~(1 << BEST_BIT)
        window.words[v] = word | (hd[v] << BEST_BIT)
    return window


def meas_error(j, t):
    return {(MEAS, t, j)}


# =============================================================================
# Program and events
# =============================================================================

class Program:
    def __init__(self, rng):
        self.lines = []
        self.rng = rng
        self.code = None
        self.runs = []
        self.late_aborts = 0

    def tables(self, code):
        if self.code is code:
            return
        self.code = code
        for j in range(code.m):
            g, k = code.place[j]
            self.lines.append(f"T {g} {k} {j} " + " ".join(map(str, code.lanes[j])))
            self.lines.append(f"C {j} {g} {k}")
        for q in range(code.n):
            checks = list(code.columns[q]) + [self.rng.randrange(CHECK_NONE)
                                              for _ in range(8 - len(code.columns[q]))]
            self.lines.append(f"Q {q} {len(code.columns[q])} " + " ".join(map(str, checks)))

    def run(self, window, flush_after=-1, flush_in_sweep=False, reset=0, gaps=(0, 3)):
        """One run: image, start, the sweep's layers and i_sweep_done."""
        self.tables(window.code)
        self.lines.append("Y")
        for v, word in window.words.items():
            kind, t, index = v
            self.lines.append(f"V {kind} {t} {index} {window.hd[v]} {window.rel[v]} "
                              f"{word:x}")
        self.lines.append(f"S {window.commit} {window.code.n}")
        layers = window.sweep()
        abort_at = self.rng.randrange(len(layers)) if (flush_in_sweep or reset) else None
        for number, (g, t, valid, unsat) in enumerate(layers):
            gap = self.rng.randint(*gaps)
            if gap:
                self.lines.append(f"G {gap}")
            self.lines.append(f"L {valid:x} {unsat:x} {g} {t}")
            if number == abort_at:
                self.lines.append("F" if flush_in_sweep else f"K {reset}")
                self.runs.append(dict(window=window, aborted=True))
                return
        self.lines.append("G 2")
        self.lines.append(f"D {flush_after}")
        self.runs.append(dict(window=window, aborted=False, late_flush=flush_after >= 0))

    def write(self, path):
        Path(path).write_text("\n".join(self.lines + ["E"]) + "\n")


def parse_events(path):
    runs, current, problems = [], None, []
    for line in Path(path).read_text().splitlines():
        f = line.split()
        if not f:
            continue
        tag = f[0]
        if tag == "ST":
            current = dict(start=int(f[1]), reads=[], writes=[], results=[], sweep=None,
                           aborts=[])
            runs.append(current)
        elif tag in ("RD", "WR"):
            variable = (int(f[2]), int(f[3]), int(f[4]))
            entry = (int(f[1]), variable, int(f[5])) + ((int(f[6], 16),) if tag == "WR" else ())
            if current is None:
                problems.append(f"{tag} before any run: {line}")
            else:
                current["reads" if tag == "RD" else "writes"].append(entry)
        elif tag == "SD":
            current["sweep"] = int(f[1])
        elif tag == "O":
            if current is None:
                problems.append(f"o_done before any run: {line}")
            else:
                current["results"].append((int(f[1]), tuple(int(x) for x in f[2:6])))
        elif tag in ("FL", "RS"):
            if current is not None:
                current["aborts"].append(int(f[1]))
        elif tag == "ERR":
            problems.append(line)
        elif tag == "DONE":
            if int(f[2]):
                problems.append(f"testbench counted {f[2]} errors")
            return runs, problems, True
        elif tag == "WATCHDOG":
            problems.append("cycle watchdog")
        else:
            problems.append(f"unparsed event line: {line}")
    return runs, problems, False


# =============================================================================
# Build, run and checks
# =============================================================================

def build_tb_osd(variables=None, checks=None):
    """Build tb_osd with tol_osd #(.VARS(variables), .CHECKS(checks)).

    Without sizes tb_osd is built at the package sizes into build/osd, the
    build of every other case. Sizes are set through the parameters VARS and
    CHECKS of tb_osd, and that build gets its own folder,
    build/osd_v<variables>_c<checks>.
    """
    sources = vsim.testbench_sources("tol_top", "tb_osd")
    missing = [s for s in sources if not Path(s).exists()]
    if missing:
        raise FileNotFoundError("sources missing: " + ", ".join(missing))
    if not list(vsim.RTL.glob("tol_osd*.sv")):
        raise FileNotFoundError(f"no rtl/tol_osd*.sv in {vsim.RTL}")
    if variables is None and checks is None:
        return vsim.build("tb_osd", sources, BUILD_NAME)
    if variables is None or checks is None:
        raise ValueError("build_tb_osd takes both sizes or neither")
    # A plain build, so the coverage of tol_osd and its cover points, whose
    # limits follow the instance's sizes, count full-size runs only.
    return vsim.build("tb_osd", sources, f"{BUILD_NAME}_v{variables}_c{checks}",
                      params={"VARS": variables, "CHECKS": checks}, coverage=False)


@pytest.fixture(scope="module")
def binary():
    return build_tb_osd()


REDUCED_VARS, REDUCED_CHECKS = 32, 64
REDUCED = (REDUCED_VARS, REDUCED_CHECKS)


@pytest.fixture(scope="module")
def reduced_binary():
    return build_tb_osd(REDUCED_VARS, REDUCED_CHECKS)


def cluster_matrix(window, expected):
    """H of the model's cluster (rows: checks, columns: variables) and rhs."""
    column = {v: c for c, v in enumerate(expected.variables)}
    seeds = set(expected.seeds)
    h = np.zeros((len(expected.checks), len(expected.variables)), dtype=np.uint8)
    for r, check in enumerate(expected.checks):
        for v in osd.check_variables(check, window.code.rows):
            if v in column:
                h[r, column[v]] = 1
    rhs = np.array([int(c in seeds) for c in expected.checks], dtype=np.uint8)
    return h, rhs


def committed_system(window, decisions):
    """Parity of every check of the committed rounds against its detector."""
    names = sorted(decisions)
    index = {v: i for i, v in enumerate(names)}
    checks = [(j, t) for t in range(window.commit) for j in range(window.code.m)]
    h = np.zeros((len(checks), len(names)), dtype=np.uint8)
    for r, check in enumerate(checks):
        for v in osd.check_variables(check, window.code.rows):
            h[r, index[v]] = 1
    x = np.array([decisions[v] for v in names], dtype=np.uint8)
    det = np.array([window.det[c] for c in checks], dtype=np.uint8)
    return GF2(h), GF2(x), GF2(det)


def check_run(name, number, window, seen, failures, cost_bound, limits=None):
    where = f"{name} run {number}"
    expected = window.expected(limits)
    want = expected.fields
    if len(seen["results"]) != 1:
        failures.append(f"{where}: {len(seen['results'])} o_done pulses, expected 1 "
                        f"(model {want})")
        return expected
    cycle, got = seen["results"][0]
    if got != want:
        failures.append(f"{where}: result {got}, model {want} (satisfied, corrected, "
                        f"failed, reason); seeds {len(expected.seeds)}, variables "
                        f"{len(expected.variables)}, checks {len(expected.checks)}")

    # best-bit writes
    words = dict(window.words)
    for _, variable, pos, word in seen["writes"]:
        if variable not in words:
            failures.append(f"{where}: write of {variable} outside the window")
            continue
        if variable[0] == MEAS and pos != window.code.place[variable[2]][1]:
            failures.append(f"{where}: write of {variable} with position {pos}, "
                            f"check map gives {window.code.place[variable[2]][1]}")
        words[variable] = word
    flips = set(expected.flips)
    for variable in {w[1] for w in seen["writes"]} | flips:
        want_word = window.words[variable] ^ ((variable in flips) << BEST_BIT)
        if words.get(variable) != want_word:
            failures.append(f"{where}: {variable} ends as {words.get(variable, 0):09x}, "
                            f"expected {want_word:09x} "
                            f"({'flipped' if variable in flips else 'unchanged'})")
    for _, variable, pos in seen["reads"]:
        if variable not in window.words:
            failures.append(f"{where}: read of {variable} outside the window")
        elif variable[0] == MEAS and pos != window.code.place[variable[2]][1]:
            failures.append(f"{where}: read of {variable} with position {pos}")

    # GF(2): the design's decisions solve the cluster and the committed checks
    decisions = {v: (words[v] >> BEST_BIT) & 1 for v in words}
    if expected.corrected:
        h, rhs = cluster_matrix(window, expected)
        x = np.array([decisions[v] ^ window.hd[v] for v in expected.variables],
                     dtype=np.uint8)
        if np.any(np.asarray(GF2(h) @ GF2(x)) != rhs):
            failures.append(f"{where}: the design's flips do not solve the cluster system")
        hc, xc, det = committed_system(window, decisions)
        if np.any(np.asarray(hc @ xc) != np.asarray(det)):
            failures.append(f"{where}: a committed check is unsatisfied after OSD")
    if expected.reason == osd.FAIL_INCONSISTENT:
        h, rhs = cluster_matrix(window, expected)
        augmented = np.hstack([h, rhs[:, None]])
        if np.linalg.matrix_rank(GF2(h)) == np.linalg.matrix_rank(GF2(augmented)):
            failures.append(f"{where}: the model calls a consistent system inconsistent")
    if expected.failed or expected.satisfied:
        if any(v for v in words if words[v] != window.words[v]):
            failures.append(f"{where}: a word changed although OSD did not correct")

    # cycles from the sweep's end to o_done
    took = cycle - seen["sweep"]
    if cost_bound and took > osd.OSD_COST:
        failures.append(f"{where}: {took} cycles from i_sweep_done to o_done, above "
                        f"OSD_COST {osd.OSD_COST}")
    seen["took"] = took
    return expected


def simulate(binary, name, program, seed=1, rd_ready=100, wr_ready=100,
             ret_latency=RD_LATENCY, ret_spread=0, cost_bound=True, limits=None):
    folder = OUT / "runs" / name
    folder.mkdir(parents=True, exist_ok=True)
    program.write(folder / "program.txt")
    code, text = vsim.run(binary, [f"program={folder / 'program.txt'}",
                                   f"events={folder / 'events.txt'}", f"seed={seed}",
                                   f"rd_ready={rd_ready}", f"wr_ready={wr_ready}",
                                   f"ret_latency={ret_latency}", f"ret_spread={ret_spread}"],
                          timeout=1200, cwd=folder, seed=seed)
    (folder / "sim.log").write_text(text)
    failures = [] if code == 0 else [f"{name}: simulator exit code {code}"]
    failures += [f"{name}: {line.strip()}" for line in text.splitlines()
                 if "%Error" in line or "Assertion failed" in line or "%Fatal" in line]
    runs, problems, finished = parse_events(folder / "events.txt") \
        if (folder / "events.txt").exists() else ([], ["no events file"], False)
    failures += [f"{name}: {p}" for p in problems]
    if not finished:
        failures.append(f"{name}: the program did not finish")
    if len(runs) != len(program.runs):
        failures.append(f"{name}: {len(runs)} runs started, program has "
                        f"{len(program.runs)}")
    results = []
    for number, (planned, seen) in enumerate(zip(program.runs, runs)):
        planned["seen"] = seen
        if planned["aborted"]:
            if seen["results"]:
                failures.append(f"{name} run {number}: o_done after the run was aborted")
            continue

        # a flush after the sweep either aborts the run or comes after o_done
        if planned.get("late_flush") and not seen["results"]:
            program.late_aborts += 1
            continue
        expected = check_run(name, number, planned["window"], seen, failures, cost_bound,
                             limits)
        results.append((expected, seen))
    return results, failures


def report(name, results, failures):
    took = [seen.get("took") for _, seen in results if seen.get("took") is not None]
    kinds = {}
    for expected, _ in results:
        key = ("satisfied" if expected.satisfied else "corrected" if expected.corrected
               else f"failed {expected.reason}")
        kinds[key] = kinds.get(key, 0) + 1
    print(f"{name}: {len(results)} runs {kinds}, cycles after the sweep "
          f"{min(took, default=0)} to {max(took, default=0)}")
    assert not failures, "\n".join(failures[:30])


def reasons(results):
    return [(e.satisfied, e.corrected, e.reason) for e, _ in results]


# =============================================================================
# Case builders
# =============================================================================

def spread_errors(code, rng, rounds, count, kind_weights=(3, 1)):
    """count isolated errors in the given rounds, data or measurement."""
    errors = set()
    for _ in range(count):
        t = rng.choice(rounds)
        if rng.random() < kind_weights[0] / sum(kind_weights):
            errors.add((DATA, t, rng.randrange(code.n)))
        else:
            errors.add((MEAS, t, rng.randrange(code.m)))
    return errors


def sizes(code, seeds, commit):
    """Cluster variable and check counts of a seed set (for case construction)."""
    found, checks = set(), set(seeds)
    for check in seeds:
        found.update(osd.check_variables(check, code.rows))
    for v in found:
        checks.update(osd.variable_checks(v, code.columns, commit))
    return len(found), len(checks)


def syndrome_seeds(code, errors, commit):
    """Committed checks made odd by a set of errors."""
    odd = {}
    for kind, t, index in errors:
        checks = [(j, t) for j in code.columns[index]] if kind == DATA \
            else [(index, t), (index, t + 1)]
        for check in checks:
            odd[check] = odd.get(check, 0) ^ 1
    return [c for c, bit in odd.items() if bit and c[1] < commit]


def errors_for_size(code, rng, commit, variables, checks, tries=20000):
    """Errors whose seeds give a cluster of exactly the wanted size.

    variables and checks are (smallest, largest) ranges of the cluster's
    counts. Errors, mostly in one round, are added until the counts land in
    both ranges or pass one of them.
    """
    for _ in range(tries):
        errors = set()
        first = rng.randrange(commit)
        while True:
            t = first if rng.random() < 0.6 else rng.randrange(commit)
            if rng.random() < 0.3:
                errors.add((MEAS, t, rng.randrange(code.m)))
            else:
                errors.add((DATA, t, rng.randrange(code.n)))
            count_v, count_c = sizes(code, syndrome_seeds(code, errors, commit), commit)
            if variables[0] <= count_v <= variables[1] and checks[0] <= count_c <= checks[1]:
                return errors
            if count_v > variables[1] or count_c > checks[1]:
                break
    raise RuntimeError(f"no error set for {variables} variables and {checks} checks")


# =============================================================================
# Tests
# =============================================================================

GROSS = gross_code(0)
WEIGHT8 = random_code(8, 48, 96, 4, 8)          # every column of weight 8
DENSE = random_code(11, 96, 96, 8, 8)           # weight 8 rows and columns


def test_consistent(binary):
    rng = random.Random(101)
    program = Program(rng)
    for number in range(12):
        commit = rng.choice([3, 6, 6, 9])
        errors = spread_errors(GROSS, rng, list(range(1, commit - 1)), rng.randint(1, 3))
        program.run(make_window(GROSS, 12, commit, errors, rng))
    results, failures = simulate(binary, "consistent", program)
    if not any(e.corrected and e.flips for e, _ in results):
        failures.append("consistent: no run was corrected with flips")
    report("consistent", results, failures)


def test_inconsistent(binary):
    rng = random.Random(102)
    program = Program(rng)
    for number in range(8):
        window = make_window(GROSS, 12, 6, set(), rng)
        # single measurement flips inside the window look like lone seeds
        for _ in range(rng.randint(1, 3)):
            j, t = rng.randrange(GROSS.m), rng.randrange(1, 4)
            window.det[(j, t)] ^= 1
        program.run(window)
    results, failures = simulate(binary, "inconsistent", program)
    if not any(e.reason == osd.FAIL_INCONSISTENT for e, _ in results):
        failures.append("inconsistent: the model found no inconsistent system")
    report("inconsistent", results, failures)


def test_rank_deficient(binary):
    """Errors in round R-1, where f(j,R-1) gives a second solution of every seed."""
    rng = random.Random(103)
    program = Program(rng)
    for number in range(8):
        commit = rng.choice([4, 6])
        errors = spread_errors(GROSS, rng, [commit - 1], rng.randint(1, 2))
        program.run(make_window(GROSS, 12, commit, errors, rng, low_errors=number % 2 == 0))
    results, failures = simulate(binary, "rank_deficient", program)
    deficient = [e for e, _ in results if e.corrected
                 and any(p is None for p in e.pivots)]
    if not deficient:
        failures.append("rank_deficient: no corrected system had a skipped column")
    report("rank_deficient", results, failures)


def test_empty(binary):
    """No seed in the committed rounds, with unsatisfied checks after them."""
    rng = random.Random(104)
    program = Program(rng)
    for number in range(4):
        errors = spread_errors(GROSS, rng, [7, 8, 10], 2) if number else set()
        program.run(make_window(GROSS, 12, 6, errors, rng))
    results, failures = simulate(binary, "empty", program)
    if [e.satisfied for e, _ in results] != [True] * 4:
        failures.append(f"empty: model results {reasons(results)}, expected 4 satisfied")
    report("empty", results, failures)


def limit_window(code, rng, commit, variables, checks):
    errors = errors_for_size(code, rng, commit, variables, checks)
    return make_window(code, 12, commit, errors, rng)


VARS, CHECKS = osd.OSD_VARS, osd.OSD_CHECKS
LIMITS = [  # code, variable range, check range, expected failure reason
    (GROSS, (VARS, VARS), (0, CHECKS), None),
    (GROSS, (VARS + 1, VARS + 1), (0, CHECKS), osd.FAIL_VARS),
    (WEIGHT8, (VARS, VARS), (CHECKS, CHECKS), None),
    (WEIGHT8, (0, VARS), (CHECKS, CHECKS), None),
    (WEIGHT8, (0, VARS), (CHECKS + 1, CHECKS + 1), osd.FAIL_CHECKS),
    (WEIGHT8, (VARS + 1, VARS + 1), (0, CHECKS), osd.FAIL_VARS),
    (DENSE, (VARS, VARS), (0, CHECKS), None),
    (DENSE, (VARS + 1, VARS + 1), (0, CHECKS), osd.FAIL_VARS),
]


def test_limits(binary):
    """Exactly OSD_VARS and OSD_CHECKS, one past each, and too many seeds."""
    rng = random.Random(105)
    program = Program(rng)
    for code, variables, checks, _ in LIMITS:
        program.run(limit_window(code, rng, 9, variables, checks))

    # more than OSD_CHECKS seeds: every check of three committed rounds
    window = make_window(GROSS, 12, 6, set(), rng)
    for t in (1, 3, 5):
        for j in range(GROSS.m):
            window.det[(j, t)] ^= 1
    program.run(window)
    results, failures = simulate(binary, "limits", program)

    expected = [e for e, _ in results]
    if len(expected) == len(LIMITS) + 1:
        for e, (code, variables, checks, reason) in zip(expected, LIMITS):
            where = f"limits: {code.name} with {variables} variables and {checks} checks"
            if reason is not None and e.reason != reason:
                failures.append(f"{where}: model reason {e.reason}, wanted {reason}")
            if reason is None:
                if e.reason in (osd.FAIL_VARS, osd.FAIL_CHECKS):
                    failures.append(f"{where}: model reason {e.reason}")
                if not (variables[0] <= len(e.variables) <= variables[1]
                        and checks[0] <= len(e.checks) <= checks[1]):
                    failures.append(f"{where}: model cluster of {len(e.variables)} "
                                    f"variables and {len(e.checks)} checks")
        last = expected[-1]
        if last.reason != osd.FAIL_CHECKS or len(last.seeds) <= CHECKS:
            failures.append(f"limits: {len(last.seeds)} seeds gave model reason {last.reason}")
    report("limits", results, failures)


def test_full_size_cost(binary):
    """Clusters of exactly OSD_VARS variables and OSD_CHECKS checks, cycles timed."""
    rng = random.Random(106)
    program = Program(rng)
    for _ in range(6):
        program.run(limit_window(WEIGHT8, rng, 9, (VARS, VARS), (CHECKS, CHECKS)))
    results, failures = simulate(binary, "full_size_cost", program)
    if not any(e.corrected for e, _ in results):
        failures.append("full_size_cost: no full-size system was corrected")
    report("full_size_cost", results, failures)


def test_weight8_columns(binary):
    rng = random.Random(107)
    program = Program(rng)
    for number in range(10):
        errors = spread_errors(WEIGHT8, rng, [1, 2, 3, 4, 5], rng.randint(1, 2))
        program.run(make_window(WEIGHT8, 12, 6, errors, rng))
    results, failures = simulate(binary, "weight8_columns", program)
    if not any(e.corrected and e.flips for e, _ in results):
        failures.append("weight8_columns: no run was corrected with flips")
    report("weight8_columns", results, failures)


def test_ties(binary):
    """Equal reliabilities, so kind, round and index decide the order."""
    rng = random.Random(108)
    program = Program(rng)
    for number in range(10):
        commit = 6
        errors = spread_errors(GROSS, rng, [commit - 2, commit - 1], rng.randint(1, 3), (1, 1))
        level = rng.choice([0, 0, 7, REL_MAX])
        program.run(make_window(GROSS, 12, commit, errors, rng, rel=lambda v, level=level:
                                level if rng.random() < 0.9 else rng.randint(0, 20)))
    results, failures = simulate(binary, "ties", program)
    tied = [e for e, _ in results if e.corrected
            and len(set(e.reliability)) < len(e.reliability) and len(e.flips)]
    if not tied:
        failures.append("ties: no corrected system had equal reliabilities")
    report("ties", results, failures)


def test_measurement_variables(binary):
    rng = random.Random(109)
    program = Program(rng)
    for number in range(8):
        errors = set()
        for _ in range(rng.randint(1, 3)):
            errors |= meas_error(rng.randrange(GROSS.m), rng.randrange(0, 5))
        program.run(make_window(GROSS, 12, 6, errors, rng))
    results, failures = simulate(binary, "measurement_variables", program)
    if not any(any(v[0] == MEAS for v in e.flips) for e, _ in results):
        failures.append("measurement_variables: no measurement variable was flipped")
    report("measurement_variables", results, failures)


def test_first_and_last_round(binary):
    """Seeds in round 0 (no f(j,-1)) and in round R-1 (no (j,R) check)."""
    rng = random.Random(110)
    program = Program(rng)
    for number in range(12):
        commit = rng.choice([1, 2, 6, 12])
        rounds = [0] if number % 2 == 0 else [commit - 1]
        errors = spread_errors(GROSS, rng, rounds, rng.randint(1, 2), (1, 1))
        program.run(make_window(GROSS, 12, commit, errors, rng))
    results, failures = simulate(binary, "first_and_last_round", program)
    windows = [run["window"] for run in program.runs]
    first = [e for e, _ in results if e.corrected and any(t == 0 for _, t in e.seeds)]
    last = [e for (e, _), w in zip(results, windows)
            if e.corrected and any(t == w.commit - 1 for _, t in e.seeds)]
    if not first or not last:
        failures.append(f"first_and_last_round: {len(first)} corrected runs with seeds in "
                        f"round 0 and {len(last)} with seeds in the last committed round")
    report("first_and_last_round", results, failures)


RANDOM_SEEDS = (201, 202, 203, 204)


@pytest.mark.parametrize("seed", RANDOM_SEEDS)
def test_random(binary, seed):
    """Random codes, windows and errors, posterior and write backpressure."""
    rng = random.Random(seed)
    program = Program(rng)
    code = [GROSS, WEIGHT8, DENSE, random_code(seed, 40, 30, 6, 4)][seed % 4]
    for number in range(10):
        length = rng.randint(2, 12)
        commit = rng.randint(1, length)
        errors = spread_errors(code, rng, list(range(length)), rng.randint(0, 4))
        program.run(make_window(code, length, commit, errors, rng,
                                low_errors=rng.random() < 0.7))
    results, failures = simulate(binary, f"random_{seed}", program, seed=seed,
                                 rd_ready=60, wr_ready=50, ret_latency=2, ret_spread=9,
                                 cost_bound=False)
    report(f"random_{seed}", results, failures)


def test_flush_and_reset(binary):
    """Flushes during the sweep and after it, a reset mid-run, then clean runs."""
    rng = random.Random(111)
    program = Program(rng)
    for number in range(10):
        errors = spread_errors(GROSS, rng, [1, 2, 3, 4], rng.randint(1, 3))
        window = make_window(GROSS, 12, 6, errors, rng)
        action = number % 5
        if action == 0:
            program.run(window, flush_after=rng.randint(0, 300))
        elif action == 1:
            program.run(window, flush_in_sweep=True)
        elif action == 2:
            program.run(window, reset=rng.randint(1, 6))
        else:
            program.run(window)
    results, failures = simulate(binary, "flush_and_reset", program, rd_ready=70,
                                 ret_spread=4, cost_bound=False)
    if len(results) < 4:
        failures.append(f"flush_and_reset: only {len(results)} runs completed")
    if not program.late_aborts:
        failures.append("flush_and_reset: no flush after the sweep came before o_done")
    report("flush_and_reset", results, failures)


# Flush cycle minus the cycle of o_done. The event log gives the cycle in
# which i_flush is high, and the edge after the cycle of o_done.
FLUSH_OFFSETS = (-2, -1, 0, 1, 2)


def flush_windows(rng):
    """A corrected, an inconsistent and a satisfied window of the gross code."""
    wanted = ["corrected", "inconsistent", "satisfied"]
    found = {}
    while len(found) < len(wanted):
        kind = wanted[len(found)]
        if kind == "corrected":
            window = make_window(GROSS, 12, 6, spread_errors(GROSS, rng, [2, 3], 2), rng)
        elif kind == "inconsistent":
            window = make_window(GROSS, 12, 6, set(), rng)
            window.det[(rng.randrange(GROSS.m), 2)] ^= 1
        else:
            window = make_window(GROSS, 12, 6, spread_errors(GROSS, rng, [8, 9], 2), rng)
        e = window.expected()
        outcome = ("corrected" if e.corrected and e.flips
                   else "inconsistent" if e.reason == osd.FAIL_INCONSISTENT
                   else "satisfied" if e.satisfied else None)
        if outcome == kind:
            found[kind] = window
    return [found[kind] for kind in wanted]


def test_flush_beside_done(binary):
    """A flush two and one cycles before o_done, in its cycle and after it.

    A flush before o_done abandons the run, so no o_done, read or write
    follows it. A flush in the cycle of o_done or after it leaves the run
    complete, with o_done in its own cycle carrying the model's result and
    writes. A clean run of the same window follows every flush.
    """
    rng = random.Random(113)
    windows = flush_windows(rng)
    calibration = Program(rng)
    for window in windows:
        calibration.run(window)
    results, failures = simulate(binary, "flush_beside_done_calibration", calibration)
    took = [seen.get("took") for _, seen in results]
    if failures or len(took) != len(windows):
        report("flush_beside_done_calibration", results, failures)

    program = Program(rng)
    placed, unplaced = [], []
    for window, length in zip(windows, took):
        for offset in FLUSH_OFFSETS:
            flush_after = length - 3 + offset
            if flush_after < 0:
                unplaced.append(f"flush_beside_done: a run of {length} cycles leaves no "
                                f"room for a flush at offset {offset}")
                continue
            placed.append((len(program.runs), window, length, offset))
            program.run(window, flush_after=flush_after, gaps=(0, 0))
            program.run(window, gaps=(0, 0))
    results, failures = simulate(binary, "flush_beside_done", program, cost_bound=False)
    failures += unplaced

    for number, window, length, offset in placed:
        where = f"flush_beside_done run {number} (offset {offset})"
        seen = program.runs[number].get("seen")
        if seen is None or seen["sweep"] is None or not seen["aborts"]:
            failures.append(f"{where}: no flush after the sweep in the event log")
            continue
        flush = seen["aborts"][0]
        if flush - (seen["sweep"] + length - 1) != offset:
            failures.append(f"{where}: flush in cycle {flush}, sweep done in cycle "
                            f"{seen['sweep']}, not {offset} cycles from o_done")
        dones = [edge - 1 for edge, _ in seen["results"]]
        if offset < 0 and dones:
            failures.append(f"{where}: o_done in cycle {dones[0]} after the flush in "
                            f"cycle {flush}")
        if offset >= 0 and dones != [flush - offset]:
            failures.append(f"{where}: o_done in cycles {dones}, expected only in cycle "
                            f"{flush - offset}, {offset} cycles before the flush")
        late = [edge - 1 for edge, *_ in seen["reads"] + seen["writes"] if edge - 1 > flush]
        if late:
            failures.append(f"{where}: posterior transfers in cycles {late} after the "
                            f"flush in cycle {flush}")
        after = program.runs[number + 1].get("seen")
        if after is not None and after.get("took") != length:
            failures.append(f"{where}: the next run took {after.get('took')} cycles, "
                            f"{length} before the flush")
    report("flush_beside_done", results, failures)



WIDE = random_code(12, 192, 192, 8, 4)          # six groups, 72 layers in 12 rounds
SEED_COUNTS = [  # code, layers with seeds, seeds per layer, extra seeds, seeds, reason
    (GROSS, 0, 0, VARS, VARS, osd.FAIL_VARS),
    (WIDE, VARS + 1, 1, 0, VARS + 1, osd.FAIL_VARS),
    (WIDE, VARS, 2, 0, CHECKS, osd.FAIL_VARS),
    (WIDE, VARS, 2, 1, CHECKS + 1, osd.FAIL_CHECKS),
]


def seeded_window(code, rng, layers, per_layer, extra):
    """Window without errors whose sweep finds the chosen checks unsatisfied.

    per_layer seeds go into each of the first layers of the sweep, and
    extra seeds into the layers after them.
    """
    window = make_window(code, 12, 12, set(), rng)
    order = [(g, t) for g, t in code.layers if t < 12]
    picked = []
    for g, t in order[:layers]:
        picked += [(j, t) for j in rng.sample(code.groups[g], per_layer)]
    spare = [(j, t) for g, t in order[layers:] for j in code.groups[g]]
    picked += rng.sample(spare, extra)
    for check in picked:
        window.det[check] ^= 1
    return window


def test_seed_counts(binary):
    """OSD_VARS seeds, one past it in more layers than the seed records hold,
    exactly OSD_CHECKS seeds and one past it."""
    rng = random.Random(112)
    program = Program(rng)
    for code, layers, per_layer, extra, _, _ in SEED_COUNTS:
        program.run(seeded_window(code, rng, layers, per_layer, extra), gaps=(0, 1))
    results, failures = simulate(binary, "seed_counts", program)
    if len(results) == len(SEED_COUNTS):
        for (e, _), (code, layers, per_layer, _, seeds, reason) in zip(results, SEED_COUNTS):
            where = f"seed_counts: {code.name} with {seeds} seeds"
            if len(e.seeds) != seeds or e.reason != reason:
                failures.append(f"{where}: model found {len(e.seeds)} seeds, reason {e.reason}")
            seed_layers = {(code.place[j][0], t) for j, t in e.seeds}
            if per_layer == 1 and len(seed_layers) != layers:
                failures.append(f"{where}: seeds in {len(seed_layers)} layers, wanted {layers}")
    report("seed_counts", results, failures)


def test_reduced_size(reduced_binary):
    """tol_osd built at VARS 32 and CHECKS 64, against the model at those limits."""
    rng = random.Random(113)
    program = Program(rng)
    wanted = []
    for variables, checks, reason in [
        ((1, REDUCED_VARS), (1, REDUCED_CHECKS), None),
        ((1, REDUCED_VARS), (1, REDUCED_CHECKS), None),
        ((REDUCED_VARS, REDUCED_VARS), (0, REDUCED_CHECKS), None),
        ((REDUCED_VARS + 1, REDUCED_VARS + 1), (0, REDUCED_CHECKS), osd.FAIL_VARS),
    ]:
        program.run(limit_window(GROSS, rng, 6, variables, checks))
        wanted.append((variables, reason))
    results, failures = simulate(reduced_binary, "reduced_size", program, limits=REDUCED)
    for (e, _), (variables, reason) in zip(results, wanted):
        if reason is None and not (e.corrected or e.reason == osd.FAIL_INCONSISTENT):
            failures.append(f"reduced_size: {variables} variables gave reason {e.reason}")
        if reason is not None and e.reason != reason:
            failures.append(f"reduced_size: {variables} variables gave reason {e.reason}, "
                            f"wanted {reason}")
    report("reduced_size", results, failures)


# =============================================================================
# Reduced size, VARS 32 and CHECKS 64
# =============================================================================

RV, RC = REDUCED
WEIGHT5 = random_code(14, 48, 96, 4, 5)         # reaches 32 variables with 64 checks
REDUCED_LIMITS = [  # code, variable range, check range, expected failure reason
    (GROSS, (RV, RV), (0, RC), None),
    (GROSS, (RV + 1, RV + 1), (0, RC), osd.FAIL_VARS),
    (WEIGHT5, (RV, RV), (RC, RC), None),
    (WEIGHT5, (RV + 1, RV + 1), (0, RC), osd.FAIL_VARS),
    (WEIGHT5, (0, RV), (RC + 1, RC + 1), osd.FAIL_CHECKS),
    (WEIGHT8, (0, RV), (RC, RC), None),
    (WEIGHT8, (0, RV), (RC + 1, RC + 1), osd.FAIL_CHECKS),
    (WEIGHT8, (RV, RV), (RC + 1, 4 * RC), osd.FAIL_CHECKS),
    (WEIGHT8, (RV + 1, RV + 1), (RC + 1, 4 * RC), osd.FAIL_VARS),
    (DENSE, (0, RV), (RC + 1, RC + 1), osd.FAIL_CHECKS),
]


def reduced_reasons(results, cases, name, failures):
    """Model reasons at the reduced sizes, and a different outcome at 64 and 128."""
    if len(results) != len(cases):
        failures.append(f"{name}: {len(results)} results for {len(cases)} cases")
        return
    for (e, _), (window, where, reason, variables, checks) in zip(results, cases):
        if reason is not None:
            if e.reason != reason:
                failures.append(f"{name}: {where}: model reason {e.reason}, wanted {reason}")
            if window.expected().reason == reason:
                failures.append(f"{name}: {where}: reason {reason} at 64 and 128 as well")
            continue
        if e.reason in (osd.FAIL_VARS, osd.FAIL_CHECKS):
            failures.append(f"{name}: {where}: model reason {e.reason}")
        if not (variables[0] <= len(e.variables) <= variables[1]
                and checks[0] <= len(e.checks) <= checks[1]):
            failures.append(f"{name}: {where}: model cluster of {len(e.variables)} "
                            f"variables and {len(e.checks)} checks")


def test_reduced_limits(reduced_binary):
    """Exactly VARS and CHECKS of the reduced build, one past each, too many seeds."""
    rng = random.Random(301)
    program = Program(rng)
    cases = []
    for code, variables, checks, reason in REDUCED_LIMITS:
        window = limit_window(code, rng, 9, variables, checks)
        program.run(window)
        cases.append((window, f"{code.name} with {variables} variables and {checks} checks",
                      reason, variables, checks))

    # 72 seeds, every check of one committed round
    window = make_window(GROSS, 12, 6, set(), rng)
    for j in range(GROSS.m):
        window.det[(j, 2)] ^= 1
    program.run(window)
    cases.append((window, f"{GROSS.m} seeds", osd.FAIL_CHECKS, None, None))

    results, failures = simulate(reduced_binary, "reduced_limits", program, limits=REDUCED)
    reduced_reasons(results, cases, "reduced_limits", failures)
    report("reduced_limits", results, failures)


REDUCED_SEED_COUNTS = [  # code, layers with seeds, seeds per layer, extra seeds, seeds, reason
    (GROSS, 0, 0, RV, RV, osd.FAIL_VARS),
    (WIDE, RV + 1, 1, 0, RV + 1, osd.FAIL_VARS),
    (WIDE, RV, 2, 0, RC, osd.FAIL_VARS),
    (WIDE, RV, 2, 1, RC + 1, osd.FAIL_CHECKS),
]


def test_reduced_seed_counts(reduced_binary):
    """VARS seeds, one past it in VARS + 1 layers, exactly CHECKS seeds and one past it."""
    rng = random.Random(302)
    program = Program(rng)
    for code, layers, per_layer, extra, _, _ in REDUCED_SEED_COUNTS:
        program.run(seeded_window(code, rng, layers, per_layer, extra), gaps=(0, 1))
    results, failures = simulate(reduced_binary, "reduced_seed_counts", program,
                                 limits=REDUCED)
    if len(results) == len(REDUCED_SEED_COUNTS):
        for (e, _), (code, layers, per_layer, _, seeds, reason) in zip(results,
                                                                       REDUCED_SEED_COUNTS):
            where = f"reduced_seed_counts: {code.name} with {seeds} seeds"
            if len(e.seeds) != seeds or e.reason != reason:
                failures.append(f"{where}: model found {len(e.seeds)} seeds, reason {e.reason}")
            seed_layers = {(code.place[j][0], t) for j, t in e.seeds}
            if per_layer == 1 and len(seed_layers) != layers:
                failures.append(f"{where}: seeds in {len(seed_layers)} layers, wanted {layers}")
    else:
        failures.append(f"reduced_seed_counts: {len(results)} results")
    if results and results[-1][0].reason == osd.FAIL_CHECKS:
        full = program.runs[-1]["window"].expected()
        if full.reason == osd.FAIL_CHECKS:
            failures.append("reduced_seed_counts: 65 seeds fail for checks at 128 as well")
    report("reduced_seed_counts", results, failures)


def test_reduced_consistent(reduced_binary):
    """Consistent systems up to the reduced sizes, most above half of them."""
    rng = random.Random(303)
    program = Program(rng)
    for number in range(12):
        commit = rng.choice([3, 6, 9])
        if number % 3 == 0:
            errors = spread_errors(GROSS, rng, list(range(1, commit - 1)), rng.randint(1, 2))
        else:
            errors = errors_for_size(GROSS, rng, commit, (RV // 2 + 1, RV), (0, RC))
        program.run(make_window(GROSS, 12, commit, errors, rng))
    results, failures = simulate(reduced_binary, "reduced_consistent", program,
                                 limits=REDUCED)
    upper = [e for e, _ in results if e.corrected and e.flips and len(e.variables) > RV // 2]
    if len(upper) < 4:
        failures.append(f"reduced_consistent: {len(upper)} corrected systems of more than "
                        f"{RV // 2} variables, wanted 4")
    report("reduced_consistent", results, failures)


def test_reduced_inconsistent(reduced_binary):
    rng = random.Random(304)
    program = Program(rng)
    for number in range(8):
        window = make_window(GROSS, 12, 6, set(), rng)
        for _ in range(rng.randint(1, 3)):
            j, t = rng.randrange(GROSS.m), rng.randrange(1, 4)
            window.det[(j, t)] ^= 1
        program.run(window)
    results, failures = simulate(reduced_binary, "reduced_inconsistent", program,
                                 limits=REDUCED)
    if sum(e.reason == osd.FAIL_INCONSISTENT for e, _ in results) < 4:
        failures.append(f"reduced_inconsistent: model results {reasons(results)}, "
                        f"wanted 4 inconsistent")
    report("reduced_inconsistent", results, failures)


def test_reduced_rank_deficient(reduced_binary):
    """Errors in round R-1 and a skipped column, at the reduced sizes."""
    rng = random.Random(305)
    program = Program(rng)
    for number in range(8):
        commit = rng.choice([4, 6])
        errors = spread_errors(GROSS, rng, [commit - 1], rng.randint(1, 2))
        program.run(make_window(GROSS, 12, commit, errors, rng, low_errors=number % 2 == 0))
    results, failures = simulate(reduced_binary, "reduced_rank_deficient", program,
                                 limits=REDUCED)
    if not any(e.corrected and any(p is None for p in e.pivots) for e, _ in results):
        failures.append("reduced_rank_deficient: no corrected system had a skipped column")
    report("reduced_rank_deficient", results, failures)


def test_reduced_full_size_cost(reduced_binary):
    """Clusters of exactly VARS 32 variables and CHECKS 64 checks, cycles timed."""
    rng = random.Random(306)
    program = Program(rng)
    for _ in range(6):
        program.run(limit_window(WEIGHT5, rng, 9, (RV, RV), (RC, RC)))
    results, failures = simulate(reduced_binary, "reduced_full_size_cost", program,
                                 limits=REDUCED)
    if not any(e.corrected for e, _ in results):
        failures.append("reduced_full_size_cost: no full-size system was corrected")
    report("reduced_full_size_cost", results, failures)


@pytest.mark.parametrize("seed", (311, 312, 313, 314))
def test_reduced_random(reduced_binary, seed):
    """Random codes, windows and errors at the reduced sizes, with backpressure."""
    rng = random.Random(seed)
    program = Program(rng)
    code = [GROSS, WEIGHT8, DENSE, random_code(seed, 40, 30, 6, 4)][seed % 4]
    for number in range(10):
        length = rng.randint(2, 12)
        commit = rng.randint(1, length)
        errors = spread_errors(code, rng, list(range(length)), rng.randint(0, 3))
        program.run(make_window(code, length, commit, errors, rng,
                                low_errors=rng.random() < 0.7))
    results, failures = simulate(reduced_binary, f"reduced_random_{seed}", program,
                                 seed=seed, rd_ready=60, wr_ready=50, ret_latency=2,
                                 ret_spread=9, cost_bound=False, limits=REDUCED)
    report(f"reduced_random_{seed}", results, failures)
