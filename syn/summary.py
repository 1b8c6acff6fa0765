#!/usr/bin/env python3
# =============================================================================
# summary.py : synthesis and timing results table
# =============================================================================
"""Collect the Yosys and OpenSTA reports of each design into one table.

Usage: summary.py OUTDIR DESIGN... Writes OUTDIR/summary.txt. Exits non-zero
when a report or a report section is missing or cannot be read, when a
setup or hold slack is negative, or when an array still inferred as a
memory is larger than the flow's memory limit.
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


MACRO_NAME = re.compile(r"^fake(?:regfile|ram7)_(\d+)x(\d+)$")
CELL_LINE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)\s*$")
FLOP_PREFIXES = ("DFF", "ASYNC_DFF", "SDF")


def parse_stat(text):
    """Cells, flops and macros of the last cell table, submodules included."""
    lines = text.splitlines()
    starts = [index for index, line in enumerate(lines)
              if re.match(r"^\s*\d+\s+\S+\s+cells\s*$", line)]
    area = re.search(r"Chip area for (?:top )?module .*?:\s*([\d.]+)", text)
    if not starts or not area:
        raise ReportError("cell count or chip area not found in synth_stat.txt")
    cells = int(lines[starts[-1]].split()[0])
    types = {}
    for line in lines[starts[-1] + 1:]:
        if not line.strip():
            break
        match = CELL_LINE.match(line)
        if not match:
            raise ReportError(f"unparsed line in synth_stat.txt: {line!r}")
        if match.group(3) == "submodules":
            break
        types[match.group(3)] = types.get(match.group(3), 0) + int(match.group(1))
    if sum(types.values()) != cells:
        raise ReportError(f"cell types of synth_stat.txt add up to {sum(types.values())}, "
                          f"not {cells}")
    unmapped = [name for name in types if name.startswith("$")]
    if unmapped:
        raise ReportError(f"unmapped cells in synth_stat.txt: {', '.join(unmapped)}")
    flops = sum(count for name, count in types.items() if name.startswith(FLOP_PREFIXES))
    macros = {}
    for name, count in types.items():
        match = MACRO_NAME.match(name)
        if match:
            macros[name] = (count, count * int(match.group(1)) * int(match.group(2)))
    return cells, float(area.group(1)), flops, macros


def parse_modules(text):
    """Local cell types and submodule counts of every module section."""
    modules = {}
    parts = re.split(r"^=== (.+) ===\s*$", text, flags=re.M)
    for name, body in zip(parts[1::2], parts[2::2]):
        if name == "design hierarchy":
            continue
        lines = body.splitlines()
        starts = [index for index, line in enumerate(lines)
                  if re.match(r"^\s*\d+\s+\S+\s+cells\s*$", line)]
        if len(starts) != 1:
            raise ReportError(f"no cell table for module {name} in synth_stat.txt")
        types = {}
        subs = {}
        target = types
        for line in lines[starts[0] + 1:]:
            if not line.strip():
                break
            match = CELL_LINE.match(line)
            if not match:
                raise ReportError(f"unparsed line in synth_stat.txt: {line!r}")
            if match.group(3) == "submodules":
                target = subs
                continue
            target[match.group(3)] = target.get(match.group(3), 0) + int(match.group(1))
        modules[name] = (types, subs)
    return modules


def subtree_types(modules, top):
    """Cell types of top, submodules included."""
    if top not in modules:
        raise ReportError(f"module {top} missing from synth_stat.txt")
    types, subs = modules[top]
    total = dict(types)
    for sub, count in subs.items():
        for name, number in subtree_types(modules, sub).items():
            total[name] = total.get(name, 0) + count * number
    return total


def type_figures(types):
    flops = sum(count for name, count in types.items() if name.startswith(FLOP_PREFIXES))
    macros = {}
    for name, count in types.items():
        match = MACRO_NAME.match(name)
        if match:
            macros[name] = (count, count * int(match.group(1)) * int(match.group(2)))
    return sum(types.values()), flops, macros


def parse_time(text, name):
    """Wall-clock seconds and peak resident memory in GB of /usr/bin/time -v."""
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.search(r"Exit status: (\d+)", text)
    if not elapsed or not peak or not status:
        raise ReportError(f"unparsed {name}")
    if int(status.group(1)) != 0:
        raise ReportError(f"{name}: exit status {status.group(1)}")
    seconds = 0.0
    for part in elapsed.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(peak.group(1)) / 1e6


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
    arrays = 0
    large = []
    ended = False
    for line in text.splitlines():
        fields = line.split()
        if ended:
            raise ReportError(f"line after end in memories.txt: {line!r}")
        if fields and fields[0] == "memory" and len(fields) == 5:
            arrays += 1
            if int(fields[4]) > MEMORY_MAX_BITS:
                large.append(f"{fields[1]} {fields[2]}x{fields[3]}")
        elif fields == ["end"]:
            ended = True
        else:
            raise ReportError(f"unparsed line in memories.txt: {line!r}")
    if not ended:
        raise ReportError("memories.txt has no end line")
    return arrays, large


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
    cells, area, flops, macros = parse_stat(read(folder / "synth_stat.txt"))
    summary = parse_summary(read(folder / "sta_summary.txt"))
    setup = parse_paths(read(folder / "setup_slow.rpt"), "setup_slow.rpt")
    hold = parse_paths(read(folder / "hold_fast.rpt"), "hold_fast.rpt")
    arrays, large = parse_memories(read(folder / "memories.txt"))
    unconstrained, loops = parse_checks(read(folder / "check_setup.rpt"))
    yosys_time = parse_time(read(folder / "yosys.time"), "yosys.time")
    sta_time = parse_time(read(folder / "sta.time"), "sta.time")
    return {"cells": cells, "area": area, "flops": flops, "macros": macros,
            "summary": summary, "setup": setup, "hold": hold, "arrays": arrays,
            "large": large, "unconstrained": unconstrained, "loops": loops,
            "seconds": yosys_time[0] + sta_time[0],
            "peak": max(yosys_time[1], sta_time[1])}


def unit_result(out, label, modules, top_memories):
    """Figures of a unit kept as hierarchy in the tol_top run."""
    folder = out / "tol_top" / "units" / label
    names = read(folder / "modules").split()
    cells, flops, macros = type_figures(subtree_types(modules, names[0]))
    summary = parse_summary(read(folder / "sta_summary.txt"))
    setup = parse_paths(read(folder / "setup_slow.rpt"), "setup_slow.rpt")
    hold = parse_paths(read(folder / "hold_fast.rpt"), "hold_fast.rpt")
    unconstrained, loops = parse_checks(read(folder / "check_setup.rpt"))
    sta_time = parse_time(read(folder / "sta.time"), "sta.time")
    arrays = [line for line in top_memories if line.split()[1].split("/")[0] in names]
    count, large = parse_memories("\n".join(arrays + ["end"]))
    return {"cells": cells, "area": float("nan"), "flops": flops, "macros": macros,
            "summary": summary, "setup": setup, "hold": hold, "arrays": count,
            "large": large, "unconstrained": unconstrained, "loops": loops,
            "seconds": sta_time[0], "peak": sta_time[1]}


def failing(error):
    raise error


def entries(out, designs):
    """Name and a result function for each design and each unit of tol_top."""
    for design in designs:
        yield design, lambda design=design: design_result(out, design)
        if design != "tol_top":
            continue
        try:
            labels = read(out / "tol_top" / "units.txt").split()
            stat = read(out / "tol_top" / "synth_stat.txt")
            modules = parse_modules(stat)
            memories = [line for line in read(out / "tol_top" / "memories.txt").splitlines()
                        if line.startswith("memory ")]
        except ReportError as error:
            yield "tol_top units", lambda error=error: failing(error)
            continue
        if not labels:
            yield "tol_top units", lambda: failing(ReportError("units.txt lists no unit"))
        for label in labels:
            yield (f"  {label}",
                   lambda label=label: unit_result(out, label, modules, memories))


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: summary.py OUTDIR DESIGN...")
    out = Path(sys.argv[1])
    failures = []
    width = 36
    table = [f"{'design':<{width}} {'cells':>8} {'flops':>7} {'area um2':>10} {'macros':>6} "
             f"{'macro bits':>10} {'setup slow':>10} {'hold fast':>9} {'unconstr':>8} "
             f"{'time s':>7} {'peak GB':>7}  result"]
    details = []
    for design, result_of in entries(out, sys.argv[2:]):
        name = design.strip()
        try:
            result = result_of()
        except (ReportError, ValueError) as error:
            failures.append(f"{name}: {error}")
            table.append(f"{design:<{width}} {'-':>8} {'-':>7} {'-':>10} {'-':>6} {'-':>10} "
                         f"{'-':>10} {'-':>9} {'-':>8} {'-':>7} {'-':>7}  no result")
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
            failures.append(f"{name}: {problem}")
        macro_count = sum(count for count, _ in result["macros"].values())
        macro_bits = sum(bits for _, bits in result["macros"].values())
        area = "-" if result["area"] != result["area"] else f"{result['area']:.1f}"
        table.append(
            f"{design:<{width}} {result['cells']:>8} {result['flops']:>7} {area:>10} "
            f"{macro_count:>6} {macro_bits:>10} {summary['setup_wns_slow']:>10.1f} "
            f"{summary['hold_wns_fast']:>9.1f} {result['unconstrained']:>8} "
            f"{result['seconds']:>7.0f} {result['peak']:>7.2f}  "
            f"{'FAIL ' + ' '.join(problems) if problems else 'pass'}")

        setup = sorted(result["setup"], key=lambda path: path["slack"])
        registers = [path for path in setup if path["group"] == "reg2reg"]
        hold = sorted(result["hold"], key=lambda path: path["slack"])
        details.append(f"{name}")
        details.append(f"  setup TNS slow {summary['setup_tns_slow']:.1f} ps, "
                       f"hold TNS fast {summary['hold_tns_fast']:.1f} ps")
        for macro, (count, bits) in sorted(result["macros"].items()):
            details.append(f"  macro {macro}: {count}, {bits} bits")
        details.append(f"  arrays inferred as memories: {result['arrays']}")
        for array in result["large"]:
            details.append(f"  array over {MEMORY_MAX_BITS} bits left as a memory: {array}")
        details.append("  worst setup paths, slow corner")
        details += [describe(path) for path in setup[:PATHS_LISTED]]
        details.append("  worst register to register setup paths, slow corner")
        details += [describe(path) for path in registers[:PATHS_LISTED]]
        details.append("  worst hold paths, fast corner")
        details += [describe(path) for path in hold[:PATHS_LISTED]]
        details.append("")

    notes = ""
    if "tol_top" in sys.argv[2:]:
        notes = ("Units indented under tol_top are its kept modules, timed alone from the\n"
                 "tol_top netlist; their time and memory are those of that STA run only.\n\n")
    text = "\n".join(table) + "\n\n" + notes + "\n".join(details)
    if failures:
        text += "\nFailures\n" + "\n".join(f"  {failure}" for failure in failures) + "\n"
    (out / "summary.txt").write_text(text)
    print(text)
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
