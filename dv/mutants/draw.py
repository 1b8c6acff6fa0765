#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL faults into the mutant table
# =============================================================================
"""Draw mutant lines of one unit with shuf and append them to mutants.tsv.

Usage: draw.py UNIT COUNT TEST [FILE ...]

Lines are drawn once with ``shuf`` from a fixed random source, half from
control logic and half from datapath logic, and each line gets the first
operator of the fixed list that applies to it. Existing rows are never
changed; a later draw only adds rows.
"""

import re
import subprocess
import sys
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


def shuf(items, seed):
    """Shuffle with the shuf command and a fixed random source."""
    source = Path("/tmp") / f"tol_mutant_seed_{seed}"
    source.write_bytes((f"{seed}" * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="\n".join(items) + "\n", text=True,
                            capture_output=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    unit, count, test = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    files = sys.argv[4:] or [f"rtl/{unit}.sv"]
    rows = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in rows}
    control, data = [], []
    for name in files:
        lines = (ROOT / name).read_text().splitlines()
        marks = in_assertion_block(lines)
        for number, text in enumerate(lines, start=1):
            if marks[number - 1] or not candidate(text):
                continue
            if (name, str(number)) in taken or mutate(text) is None:
                continue
            key = f"{name}:{number}"
            (control if is_control(text) else data).append(key)
    wanted_control = (count + 1) // 2
    picks = shuf(control, unit)[:wanted_control]
    picks += shuf(data, unit + "-data")[:count - len(picks)]
    if len(picks) < count:
        picks += shuf([key for key in control if key not in picks],
                      unit + "-more")[:count - len(picks)]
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
