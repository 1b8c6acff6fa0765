#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy of rtl/ and run its test
# =============================================================================
"""Run the deliberate test bugs of mutants.tsv, each on its own copy of rtl/.

Usage: run_mutants.py [--jobs N] [UNIT ...]  (default: the units of ci_units.txt)

Every copy is made and elaborated first, then the mutants' tests run N at a
time (default JOBS from the environment, or 4), longest first. Rows whose test
builds tb_engine or tb_top run on two of the N workers, because vsim.py lets
those builds run one at a time (TOL_HEAVY_BUILDS). Testbenches are
built through dv/tests/vsim.py, so a testbench whose sources the mutant does
not touch is built once and shared by every mutant and by a plain make test.
A mutant is killed when its test fails. A mutant whose file does not
elaborate in slang, or whose copy does not build, or whose line is no longer
in the file, is reported as such and is no kill; such a row leaves the table.
The script exits non-zero when a mutant survives or cannot be applied.
"""

import argparse
import os
import shutil
import subprocess
import sys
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
    return ("killed" if result.returncode != 0 else "survived"), seconds


HEAVY_TESTS = ("test_engine", "test_top")


def heavy(row):
    """True when the row's test builds tb_engine or tb_top, one at a time."""
    return any(name.startswith(HEAVY_TESTS) for name in row["test"].split("+"))


def weight(row):
    """Whole test files and several cases run longest, so they start first."""
    tests = row["test"].split("+")
    return (sum(1 if "::" in name else 10 for name in tests), row["id"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "4")))
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    units = args.units
    if not units:
        units = [line.split("#")[0].strip()
                 for line in (HERE / "ci_units.txt").read_text().splitlines()]
        units = [unit for unit in units if unit]
    rows = [row for row in load_rows() if row["unit"] in units]
    if not rows:
        print("no mutants selected")
        return 1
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

    # Heavy builds wait for one another in vsim, so the rows that need them
    # get their own two workers and never hold up the rest.
    lanes = [sorted([row for row in ready if heavy(row)], key=weight, reverse=True),
             sorted([row for row in ready if not heavy(row)], key=weight, reverse=True)]
    heavy_workers = min(2, max(1, args.jobs // 2)) if lanes[0] else 0
    workers = [heavy_workers, max(1, args.jobs - heavy_workers)]
    pools = [ThreadPoolExecutor(max_workers=count) for count in workers if count]
    futures = {}
    for pool, lane in zip(pools, [lane for lane, count in zip(lanes, workers) if count]):
        futures.update({row["id"]: pool.submit(run, row) for row in lane})
    for key, future in futures.items():
        outcomes[key] = future.result()
    for pool in pools:
        pool.shutdown()

    failures = 0
    excused = 0
    for row in rows:
        outcome, seconds = outcomes[row["id"]]
        if outcome == "survived" and row["id"] in waived:
            outcome = "survived, waived: " + waived[row["id"]]
            excused += 1
        elif outcome != "killed":
            failures += 1
        print(f"{row['id']}\t{row['unit']}\t{row['operator']}\t{seconds:6.0f} s\t{outcome}",
              flush=True)
    killed = len(rows) - failures - excused
    print(f"mutants: {killed} killed, {excused} waived, {failures} not killed, of {len(rows)}, "
          f"{args.jobs} at a time, {time.time() - started:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
