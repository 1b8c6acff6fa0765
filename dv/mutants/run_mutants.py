#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy of rtl/ and run its test
# =============================================================================
"""Run the deliberate test bugs of mutants.tsv, each on its own copy of rtl/.

Usage: run_mutants.py [UNIT ...]  (default: the units listed in ci_units.txt)

A mutant is killed when its test fails. A mutant whose file does not
elaborate in slang, or whose copy does not build, or whose line is no longer
in the file, is reported as such and is no kill; such a row leaves the table.
The script exits non-zero when a mutant survives or cannot be applied.
"""

import os
import shutil
import subprocess
import sys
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


def run(row):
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
    env = {**os.environ, "TOL_RTL_DIR": str(rtl_copy),
           "TOL_BUILD_PREFIX": f"mutants/{row['id']}", "TOL_MUTANT": row["id"]}
    result = subprocess.run(
        [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
         *[f"dv/tests/{name}" for name in row["test"].split("+")]],
        cwd=ROOT, env=env, capture_output=True, text=True)
    (target / "pytest.log").write_text(result.stdout + result.stderr)
    if "verilator build of" in result.stdout:
        return "no build"
    return "killed" if result.returncode != 0 else "survived"


def main():
    units = sys.argv[1:]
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
    failures = 0
    excused = 0
    workers = max(1, min(len(rows), (os.cpu_count() or 2) // 2))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        outcomes = list(pool.map(run, rows))
    for row, outcome in zip(rows, outcomes):
        if outcome == "survived" and row["id"] in waived:
            outcome = "survived, waived: " + waived[row["id"]]
            excused += 1
        elif outcome != "killed":
            failures += 1
        print(f"{row['id']}\t{row['unit']}\t{row['operator']}\t{outcome}", flush=True)
    killed = len(rows) - failures - excused
    print(f"mutants: {killed} killed, {excused} waived, {failures} not killed, of {len(rows)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
