#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy of rtl/ and run its test
# =============================================================================
"""Run the deliberate test bugs of mutants.tsv, each on its own copy of rtl/.

Usage: run_mutants.py [--jobs N] [--rows ID,...] [UNIT ...]
(default: the units of ci_units.txt; --rows runs only the rows named)

Every copy is made and elaborated first, then the mutants' tests run N at a
time (default JOBS from the environment, or 4), longest first. A row whose
test builds tb_engine or tb_top is started only while fewer than
TOL_HEAVY_BUILDS such rows run (default 1, 0 for half of N), because each
build needs about a gigabyte, and a free worker meanwhile takes the next
light row. Testbenches are
built through dv/tests/vsim.py, so a testbench whose sources the mutant does
not touch is built once and shared by every mutant and by a plain make test.
The rows of one test file wait for the first of them to finish, which
compiles its testbenches into the compiler cache, so the later builds
compile only the files that their mutant changed.
A mutant is killed when its test fails. A survivor listed in proofs.tsv is
then compared with rtl/ by eqy on the module named there, with the
unchanged submodules named there as black boxes, and counts as equivalent
only when eqy passes. A mutant whose file does not
elaborate in slang, or whose copy does not build, or whose line is no longer
in the file, is reported as such and is no kill; such a row leaves the table.
The script exits non-zero when a mutant survives or cannot be applied.
"""

import argparse
import os
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
WORK = ROOT / "build" / "mutants"


def load_rows():
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line]


def apply(row, rtl_copy):
    """Replace the old text on its line (or the nearest line holding it)."""
    path = rtl_copy / Path(row["file"]).relative_to("rtl")
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    order = sorted(range(len(lines)), key=lambda index: abs(index - number))
    for index in order:
        if lines[index].strip() == row["old"]:
            indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + row["new"] + "\n"
            path.write_text("".join(lines))
            return True
    return False


def prepare(row):
    """Copy rtl/, apply the mutant and elaborate the copy; return None or why not."""
    target = WORK / row["id"]
    if target.exists():
        shutil.rmtree(target)
    rtl_copy = target / "rtl"
    shutil.copytree(ROOT / "rtl", rtl_copy)
    if not apply(row, rtl_copy):
        return "line gone"
    sources = [line.split("//")[0].strip()
               for line in (ROOT / "rtl" / "tol_top.f").read_text().splitlines()]
    sources = [str(rtl_copy / Path(line).relative_to("rtl")) for line in sources if line]
    elaborate = subprocess.run(["slang", "-q", "--top", "tol_top", *sources],
                               capture_output=True, text=True)
    (target / "slang.log").write_text(elaborate.stdout + elaborate.stderr)
    if elaborate.returncode != 0:
        return "no build"
    return None


def run(row):
    target = WORK / row["id"]
    started = time.time()
    env = {key: value for key, value in os.environ.items() if key != "TOL_COVERAGE"}
    env.update({"TOL_RTL_DIR": str(target / "rtl"),
                "TOL_BUILD_PREFIX": f"mutants/{row['id']}", "TOL_MUTANT": row["id"]})
    result = subprocess.run(
        [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
         *[f"dv/tests/{name}" for name in row["test"].split("+")]],
        cwd=ROOT, env=env, capture_output=True, text=True)
    (target / "pytest.log").write_text(result.stdout + result.stderr)
    seconds = time.time() - started
    if "verilator build of" in result.stdout:
        return "no build", seconds
    # a wall-clock time-out fails the test but is no kill
    if "TimeoutExpired" in result.stdout:
        return "timed out", seconds
    # only failed tests kill; an interrupted or empty pytest run does not
    if result.returncode == 1:
        return "killed", seconds
    if result.returncode == 0:
        return "survived", seconds
    return f"pytest exited with {result.returncode}", seconds


def load_proofs():
    lines = (HERE / "proofs.tsv").read_text().splitlines()[1:]
    return {fields[0]: fields for fields in (line.split("\t") for line in lines) if fields[0]}


def prove(row, top, blackboxes):
    """Run eqy on rtl/ against the mutant's copy; return the outcome."""
    target = WORK / row["id"]
    copy_file = (target / row["file"]).read_text()
    if any(f"module {name}" in copy_file for name in blackboxes):
        return "survived, a black box of the proof holds the mutant"
    listed = [line.split("//")[0].strip()
              for line in (ROOT / "rtl" / "tol_top.f").read_text().splitlines()]
    listed = [line for line in listed if line]
    options = " ".join(f"--blackboxed-module {name}" for name in blackboxes)

    def design(folder):
        files = " ".join(str(folder / Path(line).relative_to("rtl")) for line in listed)
        return f"read_slang -D SYNTHESIS --top {top} {options} {files}\nprep -top {top}\n"

    # one partition per module keeps the run to minutes
    config = (f"[gold]\n{design(ROOT / 'rtl')}\n[gate]\n{design(target / 'rtl')}\n"
              "[collect *]\ngroup *\n\n[strategy sat]\nuse sat\ndepth 5\n")
    folder = target / "eqy"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir()
    (folder / "mutant.eqy").write_text(config)
    try:
        result = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=folder,
                                capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "survived, eqy timed out"
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "equivalent (eqy)"
    return f"survived, eqy exited with {result.returncode}"


HEAVY_TESTS = ("test_engine", "test_top")


def heavy(row):
    """True when the row's test builds tb_engine or tb_top, one at a time."""
    return any(name.startswith(HEAVY_TESTS) for name in row["test"].split("+"))


def group(row):
    """The test files of a row, whose builds share the compiler cache."""
    return frozenset(name.split("::")[0] for name in row["test"].split("+"))


def weight(row):
    """Whole test files and several cases run longest, so they start first."""
    tests = row["test"].split("+")
    return (sum(1 if "::" in name else 10 for name in tests), row["id"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "4")))
    parser.add_argument("--rows", default="")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    chosen = {name for name in args.rows.split(",") if name}
    units = args.units
    if not units:
        units = [line.split("#")[0].strip()
                 for line in (HERE / "ci_units.txt").read_text().splitlines()]
        units = [unit for unit in units if unit]
    rows = [row for row in load_rows() if row["unit"] in units]
    if chosen:
        rows = [row for row in load_rows() if row["id"] in chosen]
        unknown = chosen - {row["id"] for row in rows}
        if unknown:
            print("no such mutant: " + ", ".join(sorted(unknown)))
            return 1
    if not rows:
        print("no mutants selected")
        return 1
    proofs = load_proofs()
    waived = {}
    waiver_file = HERE / "waivers.tsv"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines()[1:]:
            key, _, reason = line.partition("\t")
            waived[key] = reason
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    started = time.time()

    # copies, then the tests on them
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        prepared = dict(zip([row["id"] for row in rows], pool.map(prepare, rows)))
    ready = [row for row in rows if prepared[row["id"]] is None]
    outcomes = {row["id"]: (prepared[row["id"]], 0.0) for row in rows
                if prepared[row["id"]] is not None}

    # Heavy rows first, at most heavy_limit at once; a worker that may not
    # start one takes the longest light row instead.
    heavy_rows = sorted([row for row in ready if heavy(row)], key=weight, reverse=True)
    light_rows = sorted([row for row in ready if not heavy(row)], key=weight, reverse=True)
    heavy_limit = int(os.environ.get("TOL_HEAVY_BUILDS", "1") or 0)
    if heavy_limit <= 0:
        heavy_limit = max(1, args.jobs // 2)
    condition = threading.Condition()
    running = [0]

    # The first row of each group leads and starts ahead of the others,
    # which wait until it ends.
    leaders = {}
    for row in heavy_rows + light_rows:
        leaders.setdefault(group(row), row["id"])
    pending = set(leaders.values())

    def ready_row(rows):
        ready = [index for index, row in enumerate(rows)
                 if row["id"] in pending or leaders[group(row)] not in pending]
        if not ready:
            return None
        first = [index for index in ready if rows[index]["id"] in pending]
        return rows.pop((first or ready)[0])

    def next_row():
        with condition:
            while True:
                if heavy_rows and running[0] < heavy_limit:
                    row = ready_row(heavy_rows)
                    if row is not None:
                        running[0] += 1
                        return row, True
                row = ready_row(light_rows)
                if row is not None:
                    return row, False
                if not heavy_rows and not light_rows:
                    return None, False
                condition.wait()

    def worker():
        while True:
            row, is_heavy = next_row()
            if row is None:
                return
            try:
                outcomes[row["id"]] = run(row)
                if outcomes[row["id"]][0] == "survived" and row["id"] in proofs:
                    _, top, blackboxes = proofs[row["id"]][:3]
                    proof_started = time.time()
                    outcome = prove(row, top, blackboxes.split())
                    seconds = outcomes[row["id"]][1] + time.time() - proof_started
                    outcomes[row["id"]] = (outcome, seconds)
            except Exception as error:  # a crash of the runner is no kill
                outcomes[row["id"]] = (f"runner error: {error}", 0.0)
            finally:
                with condition:
                    if is_heavy:
                        running[0] -= 1
                    pending.discard(row["id"])
                    condition.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    failures = 0
    excused = 0
    proved = 0
    for row in rows:
        outcome, seconds = outcomes[row["id"]]
        if outcome == "survived" and row["id"] in waived:
            outcome = "survived, waived: " + waived[row["id"]]
            excused += 1
        elif outcome == "equivalent (eqy)":
            proved += 1
        elif outcome != "killed":
            failures += 1
        print(f"{row['id']}\t{row['unit']}\t{row['operator']}\t{seconds:6.0f} s\t{outcome}",
              flush=True)
    killed = len(rows) - failures - excused - proved
    print(f"mutants: {killed} killed, {proved} proved equivalent, {excused} waived, "
          f"{failures} not killed, of {len(rows)}, "
          f"{args.jobs} at a time, {time.time() - started:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
