#!/usr/bin/env python3
# =============================================================================
# summary.py : synthesis and timing results table
# =============================================================================
"""Collect the Yosys and OpenSTA reports of each design into one table.

Usage: summary.py OUTDIR DESIGN... Writes OUTDIR/summary.txt. Exits non-zero
when a report or a report section is missing or cannot be read, when a
setup or hold slack is negative, or when an array outside the RAM wrappers
is larger than the flow's memory limit.
"""

import re
import sys
from pathlib import Path

MEMORY_MAX_BITS = 4096
PATHS_LISTED = 3

PIN_LINE = re.compile(
    r"^\s*(?:\d+\s+)?[-\d.]+\s+[-\d.]+\s+[\^v]\s+(\S+)\s+\((\S+)\)\s*$")
NET_LINE = re.compile(r"^\s+(\S+)\s+\(net\)\s*$")
SLACK_LINE = re.compile(r"^\s*(-?[\d.]+)\s+slack\s+\((MET|VIOLATED)\)")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def parse_stat(text):
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.M)
    area = re.search(r"Chip area for (?:top )?module .*?:\s*([\d.]+)", text)
    if not cells or not area:
        raise ReportError("cell count or chip area not found in synth_stat.txt")
    return int(cells.group(1)), float(area.group(1))


def parse_summary(text):
    values = {}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"unparsed line in sta_summary.txt: {line!r}")
        try:
            values[fields[0]] = float(fields[1])
        except ValueError as error:
            raise ReportError(f"unparsed value in sta_summary.txt: {line!r}") from error
    for key in ("setup_wns_slow", "hold_wns_fast", "setup_tns_slow", "hold_tns_fast"):
        if key not in values:
            raise ReportError(f"{key} missing from sta_summary.txt")
        if abs(values[key]) > 1e20:
            raise ReportError(f"{key} has no timed path")
    return values


def instance_of(pin):
    return pin.rsplit("/", 1)[0] if "/" in pin else pin


def parse_paths(text, name):
    if "No paths found" in text:
        raise ReportError(f"{name}: no paths found")
    paths = []
    for block in text.split("Startpoint: ")[1:]:
        lines = block.splitlines()
        start = lines[0].split(" (")[0]
        end = None
        group = None
        slack = None
        pins = []
        nets = []
        for line in lines[1:]:
            if line.startswith("Endpoint: "):
                end = line[len("Endpoint: "):].split(" (")[0]
            elif line.startswith("Path Group: "):
                group = line[len("Path Group: "):].strip()
            match = PIN_LINE.match(line)
            if match and match.group(2) not in ("in", "out"):
                pins.append((match.group(1), match.group(2)))
            match = NET_LINE.match(line)
            if match:
                nets.append(match.group(1))
            match = SLACK_LINE.match(line)
            if match:
                slack = float(match.group(1))
                break
        if end is None or group is None or slack is None:
            raise ReportError(f"{name}: unparsed path from {start}")
        # cells between the launching and capturing element
        inner = []
        for pin, _ in pins:
            instance = instance_of(pin)
            if instance in (start, end) or instance in inner:
                continue
            inner.append(instance)
        named = []
        for net in nets:
            if net.startswith(("_", "$")) or net in named:
                continue
            named.append(net)
        paths.append({"start": start, "end": end, "group": group,
                      "slack": slack, "levels": len(inner), "nets": named})
    if not paths:
        raise ReportError(f"{name}: no path sections")
    return paths


def parse_memories(text):
    large = []
    wrappers = None
    for line in text.splitlines():
        fields = line.split()
        if fields and fields[0] == "memory" and len(fields) == 5:
            if int(fields[4]) > MEMORY_MAX_BITS:
                large.append(f"{fields[1]} {fields[2]}x{fields[3]}")
        elif fields and fields[0] == "wrapper_arrays" and len(fields) == 2:
            wrappers = int(fields[1])
        else:
            raise ReportError(f"unparsed line in memories.txt: {line!r}")
    if wrappers is None:
        raise ReportError("wrapper array count missing from memories.txt")
    return wrappers, large


def parse_checks(text):
    unconstrained = re.search(r"Warning: There (?:is|are) (\d+) unconstrained endpoints?", text)
    loops = re.search(r"Warning: There (?:is|are) (\d+) combinational loops?", text)
    if "tns max" not in text:
        raise ReportError("check_setup.rpt has no tns line")
    return (int(unconstrained.group(1)) if unconstrained else 0,
            int(loops.group(1)) if loops else 0)


def describe(path):
    nets = ", ".join(path["nets"][:6]) if path["nets"] else "-"
    return (f"    {path['slack']:8.1f}  {path['group']:<8} levels {path['levels']:<3} "
            f"{path['start']} -> {path['end']}\n"
            f"              via {nets}")


def design_result(out, design):
    folder = out / design
    cells, area = parse_stat(read(folder / "synth_stat.txt"))
    summary = parse_summary(read(folder / "sta_summary.txt"))
    setup = parse_paths(read(folder / "setup_slow.rpt"), "setup_slow.rpt")
    hold = parse_paths(read(folder / "hold_fast.rpt"), "hold_fast.rpt")
    wrappers, large = parse_memories(read(folder / "memories.txt"))
    unconstrained, loops = parse_checks(read(folder / "check_setup.rpt"))
    return {"cells": cells, "area": area, "summary": summary, "setup": setup,
            "hold": hold, "wrappers": wrappers, "large": large,
            "unconstrained": unconstrained, "loops": loops}


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: summary.py OUTDIR DESIGN...")
    out = Path(sys.argv[1])
    failures = []
    table = [f"{'design':<18} {'cells':>8} {'area um2':>10} {'setup slow':>11} "
             f"{'hold fast':>10} {'arrays':>6} {'unconstr':>8}  result"]
    details = []
    for design in sys.argv[2:]:
        try:
            result = design_result(out, design)
        except (ReportError, ValueError) as error:
            failures.append(f"{design}: {error}")
            table.append(f"{design:<18} {'-':>8} {'-':>10} {'-':>11} {'-':>10} "
                         f"{'-':>6} {'-':>8}  no result")
            continue
        summary = result["summary"]
        problems = []
        if summary["setup_wns_slow"] < 0:
            problems.append("setup")
        if summary["hold_wns_fast"] < 0:
            problems.append("hold")
        if result["large"]:
            problems.append("memory")
        if result["loops"]:
            problems.append("loop")
        for problem in problems:
            failures.append(f"{design}: {problem}")
        table.append(
            f"{design:<18} {result['cells']:>8} {result['area']:>10.1f} "
            f"{summary['setup_wns_slow']:>11.1f} {summary['hold_wns_fast']:>10.1f} "
            f"{result['wrappers']:>6} {result['unconstrained']:>8}  "
            f"{'FAIL ' + ' '.join(problems) if problems else 'pass'}")

        setup = sorted(result["setup"], key=lambda path: path["slack"])
        registers = [path for path in setup if path["group"] == "reg2reg"]
        hold = sorted(result["hold"], key=lambda path: path["slack"])
        details.append(f"{design}")
        details.append(f"  setup TNS slow {summary['setup_tns_slow']:.1f} ps, "
                       f"hold TNS fast {summary['hold_tns_fast']:.1f} ps")
        for array in result["large"]:
            details.append(f"  array over {MEMORY_MAX_BITS} bits kept as flops: {array}")
        details.append("  worst setup paths, slow corner")
        details += [describe(path) for path in setup[:PATHS_LISTED]]
        details.append("  worst register to register setup paths, slow corner")
        details += [describe(path) for path in registers[:PATHS_LISTED]]
        details.append("  worst hold paths, fast corner")
        details += [describe(path) for path in hold[:PATHS_LISTED]]
        details.append("")

    text = "\n".join(table) + "\n\n" + "\n".join(details)
    if failures:
        text += "\nFailures\n" + "\n".join(f"  {failure}" for failure in failures) + "\n"
    (out / "summary.txt").write_text(text)
    print(text)
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
