#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL faults into the mutant table
# =============================================================================
"""Draw mutant lines of one unit with shuf and append them to mutants.tsv.

Usage: draw.py [--since COMMIT] UNIT COUNT TEST [FILE ...]

With --since only the lines that ``git diff COMMIT -- FILE`` marks as added
or changed are drawn, and the commit is part of the random source, so a
second draw on a unit takes lines of its own. The draw of the
post-processing work took 8 rows over the whole files of tol_osd, whose
lines are all new, and with ``--since 84c0c1d`` 4 rows on tol_graph, 2 on
tol_iterctl and 2 on tol_csr. At eight rows in proportion to their changed
lines, tol_vnp (two that an operator fits) and tol_cnp (none) get no row.
Lines are drawn once with ``shuf`` from a fixed random source, half from
control logic and half from datapath logic, and each line gets the first
operator of the fixed list that applies to it. Existing rows are never
changed; a later draw only adds rows.
"""

import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n"

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r"(?<![<>=])>=", ">"),
    ("lt-to-le", r"(?<![<\-])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![\->])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("not-dropped", r"!(?!=)", ""),
    ("xor-to-and", r"(?<!\^)\^(?!\^)", "&"),
]

CONTROL_WORDS = {
    "state", "valid", "ready", "count", "ptr", "level", "busy", "pending",
    "done", "start", "grant", "stall", "hold", "open", "close", "full",
    "empty", "first", "last", "issue", "epoch", "iter", "run", "swap",
    "drain", "flush", "wait", "kill", "token", "tag", "req", "ack", "en",
    "we", "sel", "select", "next", "head", "tail", "phase", "mode"}


def is_control(text):
    """A line is control logic when a name part is a control word."""
    parts = re.split(r"[^a-z0-9]+", text.split("//")[0].lower())
    return any(part in CONTROL_WORDS for part in parts)


def candidate(text):
    """Return True when a line is logic that a one-line fault can change."""
    stripped = text.strip()
    if not stripped or stripped.startswith("//"):
        return False
    skip = ("assert", "property", "input", "output", "logic ", "localparam",
            "parameter", "module", "endmodule", "typedef", "import", "`",
            "function", "return", "$", "case", "default")
    if stripped.startswith(skip) or "assert property" in stripped:
        return False
    if re.search(r"begin\s*:\s*g_", stripped) or "$fatal" in stripped:
        return False
    return any(re.search(pattern, stripped.split("//")[0])
               for _, pattern, _ in OPERATORS)


def mutate(text):
    """Apply the first operator of the list that matches; None if none."""
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new = re.sub(pattern, replacement, code, count=1)
            return name, new + (("//" + comment) if comment else "")
    return None


def in_assertion_block(lines):
    """Mark lines inside the SYNTHESIS-excluded assertion section."""
    marks = []
    inside = False
    for text in lines:
        if "`ifndef SYNTHESIS" in text:
            inside = True
        marks.append(inside)
        if inside and "`endif" in text:
            inside = False
    return marks


def changed_lines(name, since):
    """Line numbers of a file that the diff from a commit adds or changes."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", name], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def shuf(items, seed):
    """Shuffle with the shuf command and a fixed random source."""
    source = Path("/tmp") / f"tol_mutant_seed_{seed}"
    source.write_bytes((f"{seed}" * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="\n".join(items) + "\n", text=True,
                            capture_output=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--since")
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("files", nargs="*")
    args = parser.parse_args()
    unit, count, test = args.unit, args.count, args.test
    files = args.files or [f"rtl/{unit}.sv"]
    seed = f"{unit}-{args.since}" if args.since else unit
    rows = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in rows}
    control, data = [], []
    for name in files:
        lines = (ROOT / name).read_text().splitlines()
        marks = in_assertion_block(lines)
        allowed = changed_lines(name, args.since) if args.since else None
        for number, text in enumerate(lines, start=1):
            if allowed is not None and number not in allowed:
                continue
            if marks[number - 1] or not candidate(text):
                continue
            if (name, str(number)) in taken or mutate(text) is None:
                continue
            key = f"{name}:{number}"
            (control if is_control(text) else data).append(key)
    wanted_control = (count + 1) // 2
    picks = shuf(control, seed)[:wanted_control] if control else []
    picks += shuf(data, seed + "-data")[:count - len(picks)] if data else []
    rest = [key for key in control if key not in picks]
    if len(picks) < count and rest:
        picks += shuf(rest, seed + "-more")[:count - len(picks)]
    next_id = max((int(row.split("\t")[0][1:]) for row in rows), default=0) + 1
    with open(TABLE, "a" if TABLE.exists() else "w") as handle:
        if not rows:
            handle.write(HEADER)
        for key in picks:
            name, number = key.split(":")
            text = (ROOT / name).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(text)
            kind = "control" if key in control else "data"
            handle.write(f"M{next_id:02d}\t{unit}\t{name}\t{number}\t{kind}\t"
                         f"{operator}\t{text.strip()}\t{new.strip()}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
