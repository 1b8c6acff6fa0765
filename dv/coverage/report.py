#!/usr/bin/env python3
# =============================================================================
# report.py : merged line, branch and cover point report
# =============================================================================
"""Merge the coverage data of one suite run and report it against the targets.

Exit status 0 only when every run left a data file (a run that its test
required to stop on an error excepted), every line of the merged data parses,
every exclusion row has a reason, matches a point and takes no reached point
(assertion code excepted), every cover point is hit, and lines and branches of
rtl/ and of each unit of UNITS both reach the target.
"""

import csv
import fnmatch
import hashlib
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import vsim  # noqa: E402

HERE = Path(__file__).resolve().parent
EXCLUSIONS = HERE / "exclusions.tsv"
COVER_POINTS = HERE / "cover_points.tsv"
TARGET = 90.0
WORST = 8

# Units with their own target, each the files of one block of rtl/
UNITS = {"tol_osd": "tol_osd*.sv"}

# Verilator point types: t=line holds statement blocks and some decision
# arms, t=branch holds if/else and ?: arms, t=user holds cover properties.
BLOCK = "block"


class ReportError(Exception):
    pass


# =============================================================================
# Data files
# =============================================================================
def check_runs(folder, errors):
    """Return the data files of every recorded run, the failed and the stopped runs.

    A run whose test required it to stop on an error (expect_failure) leaves
    no data when it exits non-zero, and only that missing file is accepted.
    """
    records = sorted((folder / "runs").glob("*.json"))
    if not records:
        errors.append(f"no runs recorded in {folder / 'runs'}")
    files = []
    failed = []
    stopped = []
    for record in records:
        try:
            entry = json.loads(record.read_text())
        except (OSError, json.JSONDecodeError) as error:
            errors.append(f"{record.name}: run record not readable ({error})")
            continue
        data = folder / Path(entry["data"]).name
        code = entry.get("returncode")
        expected = entry.get("expect_failure") is True and isinstance(code, int) and code != 0
        if expected and not data.is_file():
            plusargs = " ".join(entry["cmd"][3:-1])
            stopped.append(f"{data.name}: {Path(entry['binary']).name} {plusargs} "
                           f"returned {code}")
            continue
        if code not in (0,):
            failed.append(f"{data.name}: testbench returned {code}")
        if not data.is_file():
            errors.append(f"{data.name}: no coverage data from {entry['binary']} "
                          f"(returned {code})")
            continue
        files.append(data)
    strays = sorted(set(folder.glob("*.dat")) - set(files) - {folder / "merged.dat"})
    for stray in strays:
        errors.append(f"{stray.name}: data file without a run record")
    return files, failed, stopped


def check_unrecorded(folder, suite, errors):
    """A testbench run outside vsim.run leaves coverage.dat in its own folder."""
    if suite is None:
        return
    base = folder.parent
    for path in sorted(base.rglob("coverage.dat")):
        if folder in path.parents or "mutants" in path.relative_to(base).parts[:1]:
            continue
        if path.stat().st_mtime >= suite["started"]:
            errors.append(f"{path.relative_to(base)}: coverage data of a testbench run "
                          f"that vsim.run did not record")


def check_suite(folder, errors):
    """The data must come from one whole, passing suite run on the current RTL."""
    record = folder / "suite.json"
    if not record.is_file():
        errors.append(f"no suite record {record}, run make test TOL_COVERAGE=1 or "
                      f"make coverage")
        return None
    suite = json.loads(record.read_text())
    paths = [arg for arg in suite["args"] if not arg.startswith("-")
             and (ROOT / arg).exists()]
    selected = [arg for arg in suite["args"] if arg in ("-k", "-m", "--deselect", "--lf")
                or arg.startswith("--deselect") or "::" in arg]
    if selected or [Path(arg) for arg in paths] != [Path("dv/tests")]:
        errors.append(f"suite.json: the data is not from a run of the whole of dv/tests "
                      f"({' '.join(suite['args'])})")
    if suite.get("status") is None:
        errors.append("suite.json: the suite run did not finish")
    elif suite["status"] != 0:
        errors.append(f"suite.json: the suite run exited with {suite['status']}, "
                      f"{suite.get('failed')} tests failed")

    # points are mapped to the current source text, which must be the tested one
    for name, digest in suite["rtl"].items():
        path = vsim.RTL / name
        if not path.is_file() or hashlib.sha256(path.read_bytes()).hexdigest() != digest:
            errors.append(f"{name}: changed since the suite started, line numbers may not match")
    for path in sorted(vsim.RTL.glob("*.sv")):
        if path.name not in suite["rtl"]:
            errors.append(f"{path.name}: added since the suite started")
    return suite


def merge(folder, files, errors):
    """Merge the data files with verilator_coverage; return the merged file."""
    merged = folder / "merged.dat"
    if merged.exists():
        merged.unlink()
    if not files:
        return None
    listing = folder / "merge.list"
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)],
                            capture_output=True, text=True)
    listing.write_text(result.stdout + result.stderr)
    if result.returncode != 0 or not merged.is_file():
        errors.append(f"verilator_coverage --write failed ({result.returncode}), "
                      f"see {listing}")
        return None
    return merged


POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse(path, errors):
    """Return (fields, count) of every point; an unparsed line is an error."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                errors.append(f"{path.name}:{number}: unparsed line {line[:80]!r}")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if not {"f", "l", "t", "o"} <= fields.keys():
                errors.append(f"{path.name}:{number}: point without file, line, type or name")
                continue
            points.append((fields, int(match.group(2))))
    return points


def line_set(text, fallback):
    """Expand an S field such as '12-14,18' into line numbers."""
    if not text:
        return set()
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {fallback}


# =============================================================================
# Exclusions
# =============================================================================
def load_exclusions(errors):
    rows = []
    with open(EXCLUSIONS, newline="") as handle:
        for number, row in enumerate(csv.reader(handle, delimiter="\t"), 1):
            if not row or row[0].startswith("#"):
                continue
            if len(row) != 3 or not row[2].strip():
                errors.append(f"exclusions.tsv:{number}: needs file, line or pattern, reason")
                continue
            rows.append({"number": number, "file": row[0].strip(), "what": row[1].strip(),
                         "reason": row[2].strip(), "points": 0})
    return rows


def synthesis_off(source):
    """Return the lines inside `ifndef SYNTHESIS ... `endif blocks."""
    lines = set()
    depth = 0
    inside = 0
    for number, text in enumerate(source, 1):
        stripped = text.strip()
        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            depth += 1
            if stripped.startswith("`ifndef SYNTHESIS") and not inside:
                inside = depth
        if inside:
            lines.add(number)
        if stripped.startswith("`endif"):
            if inside == depth:
                inside = 0
            depth -= 1
    return lines


def function_lines(source, function):
    """Return the lines of every body of the named function, header to endfunction."""
    lines = set()
    header = re.compile(rf"^\s*function\b.*\b{re.escape(function)}\s*\(")
    inside = False
    for number, text in enumerate(source, 1):
        if not inside and header.search(text):
            inside = True
        if inside:
            lines.add(number)
            if re.match(r"^\s*endfunction\b", text):
                inside = False
    return lines


# A line or pattern may be followed by one point kind, such as cond_then, to
# take only that arm of a line that holds several.
KINDS = {"block", "if", "else", "elsif", "case", "cond_then", "cond_else"}


def excluded_by(row, name, line, kind, source, off_lines):
    if row["file"] not in ("*", name):
        return False
    what = row["what"]
    head, _, last = what.rpartition(" ")
    if head and last in KINDS and (head.isdigit() or head.endswith("/")):
        if kind != last:
            return False
        what = head
    if what == "ifndef SYNTHESIS":
        return line in off_lines
    if what.startswith("function "):
        key = (name, what)
        if key not in _FUNCTIONS:
            _FUNCTIONS[key] = function_lines(source, what.split(None, 1)[1])
        return line in _FUNCTIONS[key]
    if what.isdigit():
        return line == int(what)
    if len(what) > 2 and what.startswith("/") and what.endswith("/"):
        return 0 < line <= len(source) and re.search(what[1:-1], source[line - 1]) is not None
    raise ReportError(f"exclusions.tsv:{row['number']}: {what!r} is not a line, "
                      f"/pattern/, 'function NAME' or 'ifndef SYNTHESIS'")


_FUNCTIONS = {}


# =============================================================================
# Lines and branches
# =============================================================================
def code_figures(points, rows, errors):
    rtl = vsim.RTL.resolve()
    merged = {}
    for fields, count in points:
        if fields["t"] not in ("line", "branch"):
            continue
        path = Path(fields["f"]).resolve()
        if rtl not in path.parents:
            continue
        key = (path.name, int(fields["l"]), fields.get("n", ""), fields["o"])
        entry = merged.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += count
        entry["lines"] |= line_set(fields.get("S", ""), int(fields["l"]))

    sources = {}
    off = {}
    files = defaultdict(lambda: {"lines": defaultdict(bool), "branches": [0, 0],
                                 "excluded": 0, "missed": [], "return_arms": 0})
    for (name, line, _column, kind), entry in sorted(merged.items()):
        if name not in sources:
            sources[name] = (rtl / name).read_text().splitlines()
            off[name] = synthesis_off(sources[name])
        hits = [row for row in rows
                if excluded_by(row, name, line, kind, sources[name], off[name])]
        figure = files[name]
        if hits:
            for row in hits:
                row["points"] += 1
                # every row but assertion code claims its points are never reached
                if row["what"] != "ifndef SYNTHESIS" and entry["count"] > 0:
                    errors.append(f"exclusions.tsv:{row['number']}: {name}:{line} is "
                                  f"excluded as {row['what']!r} but was reached "
                                  f"{entry['count']} times")
            figure["excluded"] += 1
            continue
        hit = entry["count"] > 0
        for number in entry["lines"]:
            figure["lines"][number] |= hit
        if kind != BLOCK:
            figure["branches"][0] += int(hit)
            figure["branches"][1] += 1
        if not hit:
            returned = kind in ARM_KINDS and return_arm(sources[name], entry["lines"])
            figure["missed"].append((line, kind + " (return arm)" if returned else kind))
            figure["return_arms"] += int(returned)
    # Verilator puts no points in package functions, so only modules count here.
    # The macro models carry no counters in a coverage build (vsim.COVER_OFF).
    models = {Path(path).name for path in vsim.filelist("tol_macros")}
    for path in map(Path, vsim.filelist("tol_top")):
        if path.name in models:
            continue
        text = path.read_text()
        code = re.search(r"\b(always_ff|always_comb|always|function)\b", text)
        if code and re.search(r"^\s*module\b", text, re.M) and path.name not in files:
            errors.append(f"{path.name}: no line or branch points in the data")
    for row in rows:
        if row["points"] == 0:
            errors.append(f"exclusions.tsv:{row['number']}: {row['file']} {row['what']!r} "
                          f"matches no point")
    return files


# Verilator 5.052 never counts an arm whose only statement is a return: its
# counter is placed after the jump out of the function. Such points stay
# missed, and the report names them so that they are not mistaken for
# untested code.
ARM_HEADER = re.compile(r"^\s*(end\s+)?(else\s+)?(if\s*\(.*\)\s*)?begin\s*$|^\s*else\s*$")
ARM_KINDS = {"if", "else", "elsif", "case"}
RETURN = re.compile(r"^\s*([\w:.', ]+:\s*)?return\b")


def return_arm(source, lines):
    """True when the statement lines of a point are one return and its arm header."""
    texts = [source[number - 1] for number in sorted(lines) if 0 < number <= len(source)]
    returns = [text for text in texts if RETURN.search(text)]
    others = [text for text in texts if not RETURN.search(text) and not ARM_HEADER.search(text)]
    return len(returns) == 1 and not others


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# =============================================================================
# Cover points
# =============================================================================
def cover_figures(points, errors):
    plan = {}
    with open(COVER_POINTS, newline="") as handle:
        for number, row in enumerate(csv.reader(handle, delimiter="\t"), 1):
            if not row or row[0].startswith("#"):
                continue
            if len(row) != 3:
                errors.append(f"cover_points.tsv:{number}: needs name, module, plan row")
                continue
            plan[row[0]] = (row[1], row[2])
    counts = defaultdict(int)
    bind = vsim.COVER_BIND.resolve()
    for fields, count in points:
        if fields["t"] == "user" and Path(fields["f"]).resolve() == bind:
            counts[fields["o"]] += count
    for name in sorted(set(counts) - set(plan)):
        errors.append(f"cover point {name} is not in cover_points.tsv")
    for name in sorted(set(plan) - set(counts)):
        errors.append(f"cover point {name} has no data (bind not compiled in any run)")
    return plan, counts


# =============================================================================
# Report
# =============================================================================
def main():
    folder = vsim.coverage_dir()
    errors = []
    out = []
    suite = check_suite(folder, errors)
    files, failed, stopped = check_runs(folder, errors)
    check_unrecorded(folder, suite, errors)
    merged = merge(folder, files, errors)
    points = parse(merged, errors) if merged else []
    rows = load_exclusions(errors)
    figures = code_figures(points, rows, errors) if points else {}
    plan, counts = cover_figures(points, errors) if points else ({}, {})

    # per file
    tests = suite.get("tests") if suite else None
    out.append(f"Coverage of rtl/ from {len(files)} data files of {tests} tests in {folder}")
    out.append("")
    out.append(f"{'file':<26} {'lines':>14} {'%':>6} {'branches':>14} {'%':>6} {'excl':>5} "
               f"{'ret':>4}")
    total = [0, 0, 0, 0]
    ranked = []
    for name, figure in sorted(figures.items()):
        line_hit = sum(figure["lines"].values())
        line_all = len(figure["lines"])
        branch_hit, branch_all = figure["branches"]
        total = [total[0] + line_hit, total[1] + line_all,
                 total[2] + branch_hit, total[3] + branch_all]
        ranked.append((percent(line_hit, line_all) + percent(branch_hit, branch_all), name))
        out.append(f"{name:<26} {line_hit:>6}/{line_all:<7} {percent(line_hit, line_all):>6.1f} "
                   f"{branch_hit:>6}/{branch_all:<7} {percent(branch_hit, branch_all):>6.1f} "
                   f"{figure['excluded']:>5} {figure['return_arms']:>4}")
    if total[1] == 0 or total[3] == 0:
        errors.append("no line or branch points of rtl/ in the data")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    out.append(f"{'total':<26} {total[0]:>6}/{total[1]:<7} {line_pct:>6.1f} "
               f"{total[2]:>6}/{total[3]:<7} {branch_pct:>6.1f}")

    # units, each held to the target on its own
    units = []
    for unit, pattern in UNITS.items():
        names = [name for name in figures if fnmatch.fnmatch(name, pattern)]
        sums = [0, 0, 0, 0]
        for name in names:
            figure = figures[name]
            sums[0] += sum(figure["lines"].values())
            sums[1] += len(figure["lines"])
            sums[2] += figure["branches"][0]
            sums[3] += figure["branches"][1]
        units.append((unit, pattern, sums))
        out.append(f"{unit + ' (' + pattern + ')':<26} {sums[0]:>6}/{sums[1]:<7} "
                   f"{percent(sums[0], sums[1]):>6.1f} {sums[2]:>6}/{sums[3]:<7} "
                   f"{percent(sums[2], sums[3]):>6.1f}")
    arms = sum(figure["return_arms"] for figure in figures.values())
    out.append(f"ret: {arms} missed points are arms whose only statement is a return, "
               f"which Verilator 5.052 never counts. They stay missed.")
    out.append("")

    # worst files and their missed points
    out.append(f"Worst-covered files, missed points (line, kind), all in {folder / 'missed.txt'}")
    for _, name in sorted(ranked)[:WORST]:
        missed = ", ".join(f"{line} {kind}" for line, kind in figures[name]["missed"][:12])
        more = len(figures[name]["missed"]) - 12
        out.append(f"  {name}: {missed}" + (f", and {more} more" if more > 0 else ""))
    out.append("")

    # exclusions
    out.append("Exclusions (points excluded, reason)")
    for row in rows:
        out.append(f"  {row['file']} {row['what']}: {row['points']}, {row['reason']}")
    out.append("")

    # cover points
    missed_covers = [name for name in plan if counts.get(name, 0) == 0]
    out.append(f"Cover points: {len(plan) - len(missed_covers)} of {len(plan)} hit")
    for name, (module, row) in plan.items():
        state = "hit" if counts.get(name, 0) else "NOT HIT"
        out.append(f"  {name:<30} {module:<18} {counts.get(name, 0):>10}  {state:<8} {row}")
    out.append("")

    # runs stopped on purpose, without data
    if stopped:
        out.append(f"Runs stopped on an error as their test requires or as a known issue, "
                   f"no data ({len(stopped)})")
        out.extend(f"  {entry}" for entry in stopped)
        out.append("")

    # runs that failed but left data
    if failed:
        out.append(f"Runs with a non-zero testbench status ({len(failed)}), data kept")
        out.extend(f"  {entry}" for entry in failed[:20])
        out.append("")

    # verdict
    verdict = []
    if not total[1] or not total[3]:
        verdict.append("no line or branch figure")
    if line_pct < TARGET:
        verdict.append(f"line coverage {line_pct:.1f}% is below the {TARGET:.0f}% target")
    if branch_pct < TARGET:
        verdict.append(f"branch coverage {branch_pct:.1f}% is below the {TARGET:.0f}% target")
    if missed_covers:
        verdict.append(f"{len(missed_covers)} cover points not hit")
    for unit, pattern, sums in units:
        if not sums[1] or not sums[3]:
            verdict.append(f"no line or branch points of {unit} ({pattern})")
            continue
        for kind, hit, points in (("line", sums[0], sums[1]), ("branch", sums[2], sums[3])):
            if percent(hit, points) < TARGET:
                verdict.append(f"{kind} coverage of {unit} {percent(hit, points):.1f}% is "
                               f"below the {TARGET:.0f}% target")
    if total[1] and total[3]:
        out.append(f"Lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
                   f"target {TARGET:.0f}% each")
    else:
        out.append("Lines and branches: no data")
    for error in errors:
        out.append(f"ERROR: {error}")
    for item in verdict:
        out.append(f"FAIL: {item}")
    passed = not errors and not verdict
    out.append("coverage: PASS" if passed else "coverage: FAIL")

    text = "\n".join(out) + "\n"
    if folder.is_dir():
        (folder / "report.txt").write_text(text)
        missed = []
        for name, figure in sorted(figures.items()):
            source = (vsim.RTL / name).read_text().splitlines()
            for line, kind in figure["missed"]:
                missed.append(f"{name}:{line}\t{kind}\t{source[line - 1].strip()}")
        (folder / "missed.txt").write_text("\n".join(missed) + "\n")
    sys.stdout.write(text)
    return 0 if passed else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"ERROR: {error}\ncoverage: FAIL")
        sys.exit(1)
