#!/usr/bin/env python3
# =============================================================================
# summary.py : synthesis, repair and timing results table
# =============================================================================
"""Collect the reports of every unit and of its timing over unit models.

Usage: summary.py OUTDIR. Reads OUTDIR/variants.txt and writes
OUTDIR/summary.txt. Exits non-zero when a report or a report section is
missing or cannot be read, when a repaired setup or hold slack is negative
alone or over the models of the units below, or when an array still
inferred as a memory is larger than the flow's memory limit.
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
MACRO_NAME = re.compile(r"^fake(?:regfile|ram7)_(\d+)x(\d+)$")
FLOP_PREFIXES = ("DFF", "ASYNC_DFF", "SDF")
MODULE_LINE = re.compile(r"^module\s+(\\\S+|[\w$]+)\s*\(")
INSTANCE_LINE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*(?:\.|$)")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def cell_types(path):
    """Instance count by cell or module type of a one-module netlist."""
    types = {}
    modules = 0
    for line in read(path).splitlines():
        if MODULE_LINE.match(line):
            modules += 1
            continue
        match = INSTANCE_LINE.match(line)
        if match and match.group(1) not in ("module", "input", "output", "inout", "wire"):
            name = match.group(1).lstrip("\\")
            types[name] = types.get(name, 0) + 1
    if modules != 1:
        raise ReportError(f"{path} holds {modules} modules, not one")
    if not types:
        raise ReportError(f"no instances in {path}")
    return types


def type_figures(types, units):
    cells = sum(count for name, count in types.items() if name not in units)
    flops = sum(count for name, count in types.items() if name.startswith(FLOP_PREFIXES))
    macros = {}
    for name, count in types.items():
        match = MACRO_NAME.match(name)
        if match:
            macros[name] = (count, count * int(match.group(1)) * int(match.group(2)))
    return cells, flops, macros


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


def parse_summary(text, keys=("setup_wns_slow", "hold_wns_fast", "setup_tns_slow",
                               "hold_tns_fast")):
    values = {}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"unparsed line in sta_summary.txt: {line!r}")
        try:
            values[fields[0]] = float(fields[1])
        except ValueError as error:
            raise ReportError(f"unparsed value in sta_summary.txt: {line!r}") from error
    for key in ("setup_wns_slow", "hold_wns_fast") + tuple(keys):
        if key not in values:
            raise ReportError(f"{key} missing from sta_summary.txt")
        if abs(values[key]) > 1e20 and key != "instances":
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



# =============================================================================
# Arrays and the macros they map to
# =============================================================================
def macro_instances(path):
    """Macro instances of a netlist as (instance name, macro, bits)."""
    found = []
    for line in read(path).splitlines():
        match = INSTANCE_LINE.match(line)
        if not match:
            continue
        macro = MACRO_NAME.match(match.group(1).lstrip("\\"))
        if macro:
            found.append((match.group(2).lstrip("\\"), match.group(1).lstrip("\\"),
                          int(macro.group(1)) * int(macro.group(2))))
    return found


def array_figures(folder, name):
    """Each RAM wrapper instance with its bits and the macros under it."""
    arrays = []
    ended = False
    for line in read(folder / "arrays.txt").splitlines():
        fields = line.split()
        if ended:
            raise ReportError(f"{name}: line after end in arrays.txt: {line!r}")
        if fields == ["end"]:
            ended = True
        elif len(fields) == 5 and fields[0] == "array" and fields[3].isdigit() \
                and fields[4].isdigit():
            arrays.append({"path": fields[1], "wrapper": fields[2], "depth": int(fields[3]),
                           "width": int(fields[4]), "macros": {}, "macro_bits": 0})
        else:
            raise ReportError(f"{name}: unparsed line in arrays.txt: {line!r}")
    if not ended:
        raise ReportError(f"{name}: arrays.txt has no end line")
    claimed = 0
    macros = macro_instances(folder / "repaired.v")
    for array in arrays:
        prefix = array["path"] + ".g_macro."
        for instance, macro, bits in macros:
            if instance.startswith(prefix):
                array["macros"][macro] = array["macros"].get(macro, 0) + 1
                array["macro_bits"] += bits
                claimed += 1
    if claimed != len(macros):
        raise ReportError(f"{name}: {len(macros) - claimed} macros outside a RAM wrapper")
    return arrays


def array_lines(name, arrays):
    """Arrays of one unit grouped by shape, and the ones on under half their bits."""
    groups = {}
    for array in arrays:
        if not array["macros"]:
            continue
        key = (array["wrapper"], array["depth"], array["width"],
               tuple(sorted(array["macros"].items())), array["macro_bits"])
        groups.setdefault(key, []).append(array["path"])
    lines = []
    sparse = []
    for (wrapper, depth, width, macros, macro_bits), paths in sorted(groups.items()):
        bits = depth * width
        tiles = " ".join(f"{macro} x{count}" for macro, count in macros)
        text = (f"{name}: {paths[0]}" + (f" and {len(paths) - 1} more" if len(paths) > 1 else "")
                + f", {wrapper} {depth} x {width}, {bits} bits on {tiles}, {macro_bits} bits, "
                f"{100.0 * bits / macro_bits:.0f} %")
        lines.append(text)
        if 2 * bits < macro_bits:
            sparse.append(text)
    return lines, sparse


# =============================================================================
# Port-to-port paths of the timing models
# =============================================================================
LIB_PIN = re.compile(r'^\s*pin\("([^"]+)"\)\s*\{')
LIB_RELATED = re.compile(r'^\s*related_pin\s*:\s*"([^"]+)";')
LIB_TYPE = re.compile(r'^\s*timing_type\s*:\s*(\w+);')


def bus_of(bit):
    return re.sub(r"\[\d+\]$", "", bit)


def model_arcs(path):
    """Combinational arcs of a timing model, as (input bit, output bit)."""
    arcs = set()
    pin = None
    related = None
    for line in read(path).splitlines():
        match = LIB_PIN.match(line)
        if match:
            pin = match.group(1)
            continue
        match = LIB_RELATED.match(line)
        if match:
            related = match.group(1)
            continue
        match = LIB_TYPE.match(line)
        if match:
            if match.group(1) == "combinational":
                if pin is None or related is None:
                    raise ReportError(f"{path.name}: combinational arc without pins")
                arcs.add((related, pin))
            related = None
    if "cell (" not in read(path):
        raise ReportError(f"{path.name}: no cell")
    return arcs


def model_paths(folder, name, children):
    """Port-to-port paths by bus, with the units they were traced through and
    the most unit instances that one traced path passes."""
    arcs = model_arcs(folder / f"{name}_slow.lib")
    if model_arcs(folder / f"{name}_fast.lib") != arcs:
        raise ReportError(f"{name}: slow and fast models differ in their port-to-port arcs")
    traced = {}
    ended = False
    for line in read(folder / "through.txt").splitlines():
        fields = line.split()
        if ended:
            raise ReportError(f"{name}: line after end in through.txt: {line!r}")
        if fields == ["end"]:
            ended = True
        elif len(fields) == 3 and fields[0] == "untraced":
            continue
        elif len(fields) >= 3 and fields[0] == "path":
            units, most = traced.get((fields[1], fields[2]), (set(), 0))
            traced[(fields[1], fields[2])] = (units | set(fields[3:]), max(most, len(fields) - 3))
        else:
            raise ReportError(f"{name}: unparsed line in through.txt: {line!r}")
    if not ended:
        raise ReportError(f"{name}: through.txt has no end line")
    buses = {}
    for start, end in sorted(arcs):
        entry = buses.setdefault((bus_of(start), bus_of(end)),
                                 {"bits": 0, "units": set(), "most": 0, "untraced": 0})
        entry["bits"] += 1
        if (start, end) in traced:
            units, most = traced[(start, end)]
            entry["units"].update(units)
            entry["most"] = max(entry["most"], most)
        elif children:
            entry["untraced"] += 1
    return buses


def unit_names(units):
    """Names of the units passed, one entry per unit however many instances."""
    return sorted({unit.rsplit(":", 1)[1] for unit in units})


def read_variants(out):
    variants = {}
    for line in read(out / "variants.txt").splitlines():
        fields = line.split()
        if len(fields) < 3 or not fields[2].isdigit():
            raise ReportError(f"unparsed line in variants.txt: {line!r}")
        variants[fields[0]] = {"module": fields[1], "instances": int(fields[2])}
    if not variants:
        raise ReportError("variants.txt lists no unit")
    return variants


def timing(folder):
    summary = parse_summary(read(folder / "sta_summary.txt"))
    setup = parse_paths(read(folder / "setup_slow.rpt"), f"{folder.name}/setup_slow.rpt")
    hold = parse_paths(read(folder / "hold_fast.rpt"), f"{folder.name}/hold_fast.rpt")
    unconstrained, loops = parse_checks(read(folder / "check_setup.rpt"))
    seconds, peak = parse_time(read(folder / "sta.time"), f"{folder.name}/sta.time")
    return {"summary": summary, "setup": setup, "hold": hold, "unconstrained": unconstrained,
            "loops": loops, "seconds": seconds, "peak": peak}


def repair_figures(folder):
    figures = {}
    for stage in ("before", "after"):
        values = parse_summary(read(folder / f"repair_{stage}.txt"),
                               ("instances", "setup_tns_slow", "hold_tns_fast"))
        figures[stage] = values
    return figures


def unit_result(out, name, variants):
    folder = out / name
    units = set(variants)
    types = cell_types(folder / "repaired.v")
    cells, flops, macros = type_figures(types, units)
    children = {child: count for child, count in types.items() if child in units}
    arrays, large = parse_memories(read(folder / "memories.txt"))
    # Glue without a register (tol_bp_engine) has no path of its own and is
    # judged over the models of its units alone.
    def untimed(error):
        return children and ("no timed path" in str(error) or "no paths found" in str(error))

    try:
        repaired = timing(folder / "sta_repaired")
    except ReportError as error:
        if not untimed(error):
            raise
        repaired = None
    try:
        repair = repair_figures(folder)
        synthesized = {"summary": repair["before"],
                       "setup": parse_paths(read(folder / "setup_slow_before.rpt"),
                                            f"{name}/setup_slow_before.rpt")}
    except ReportError as error:
        if not untimed(error):
            raise
        repair = synthesized = None
    seconds = 0.0
    peak = 0.0
    for step in ("yosys", "repair", "model/model"):
        step_seconds, step_peak = parse_time(read(folder / f"{step}.time"), f"{name}/{step}.time")
        seconds += step_seconds
        peak = max(peak, step_peak)
    models = timing(folder / "sta_models") if children else None
    combinational = model_paths(folder / "model", name, children)
    memories = array_figures(folder, name)
    timed = [result for result in (repaired, models) if result]
    return {"cells": cells, "flops": flops, "macros": macros, "children": children,
            "arrays": arrays, "large": large, "repaired": repaired, "models": models,
            "combinational": combinational, "memories": memories,
            "synthesized": synthesized, "repair": repair,
            "seconds": seconds + sum(result["seconds"] for result in timed),
            "peak": max([peak] + [result["peak"] for result in timed])}


def totals(name, results, variants):
    """Cells, flops and macros of a unit with every unit below it."""
    result = results[name]
    cells = result["cells"]
    flops = result["flops"]
    macros = dict(result["macros"])
    for child, count in result["children"].items():
        if child not in results:
            raise ReportError(f"{child} has no result")
        child_cells, child_flops, child_macros = totals(child, results, variants)
        cells += count * child_cells
        flops += count * child_flops
        for macro, (number, bits) in child_macros.items():
            old = macros.get(macro, (0, 0))
            macros[macro] = (old[0] + count * number, old[1] + count * bits)
    return cells, flops, macros


def path_lines(title, paths):
    return [f"  {title}"] + [describe(path) for path in paths[:PATHS_LISTED]]


def row(label, count, cells, flops, macro_count, macro_bits, setup, hold, setup_before,
        hold_before, seconds, peak, verdict):
    return (f"{label:<22} {count:>4} {cells:>9} {flops:>8} {macro_count:>6} {macro_bits:>10} "
            f"{setup:>10} {hold:>9} {setup_before:>10} {hold_before:>9} {seconds:>7} "
            f"{peak:>7}  {verdict}")


def macro_figures(macros):
    return (sum(count for count, _ in macros.values()),
            sum(bits for _, bits in macros.values()))


def number(value):
    return f"{value:.1f}"


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: summary.py OUTDIR")
    out = Path(sys.argv[1])
    failures = []
    table = [row("unit", "inst", "cells", "flops", "macros", "macro bits", "setup slow",
                 "hold fast", "setup syn", "hold syn", "time s", "peak GB", "result")]
    details = []
    try:
        variants = read_variants(out)
    except ReportError as error:
        variants = {}
        failures.append(str(error))
    results = {}
    for name, variant in variants.items():
        try:
            result = unit_result(out, name, variants)
        except (ReportError, ValueError) as error:
            failures.append(f"{name}: {error}")
            table.append(row(name, variant["instances"], *["-"] * 10, "no result"))
            continue
        results[name] = result
        synthesized = result["synthesized"]["summary"] if result["synthesized"] else None
        problems = []
        if result["repaired"]:
            repaired = result["repaired"]["summary"]
            if repaired["setup_wns_slow"] < 0:
                problems.append("setup")
            if repaired["hold_wns_fast"] < 0:
                problems.append("hold")
            if result["repaired"]["loops"]:
                problems.append("loop")
            setup_text = number(repaired["setup_wns_slow"])
            hold_text = number(repaired["hold_wns_fast"])
        else:
            setup_text = hold_text = "no path"
        if result["large"]:
            problems.append("memory")
        models = result["models"]
        if models:
            if models["summary"]["setup_wns_slow"] < 0:
                problems.append("setup over units")
            if models["summary"]["hold_wns_fast"] < 0:
                problems.append("hold over units")
            if models["loops"]:
                problems.append("loop over units")
        failures += [f"{name}: {problem}" for problem in problems]
        table.append(row(name, variant["instances"], result["cells"], result["flops"],
                         *macro_figures(result["macros"]), setup_text, hold_text,
                         number(synthesized["setup_wns_slow"]) if synthesized else "no path",
                         number(synthesized["hold_wns_fast"]) if synthesized else "no path",
                         f"{result['seconds']:.0f}",
                         f"{result['peak']:.2f}",
                         "FAIL " + ", ".join(problems) if problems else "pass"))
        if models and name != "tol_top":
            table.append(row("  over its units", variant["instances"], "-", "-", "-", "-",
                             number(models["summary"]["setup_wns_slow"]),
                             number(models["summary"]["hold_wns_fast"]), "-", "-",
                             f"{models['seconds']:.0f}", f"{models['peak']:.2f}",
                             "FAIL" if any("over units" in problem for problem in problems)
                             else "pass"))

        details.append(name)
        if result["repair"]:
            before = result["repair"]["before"]
            after = result["repair"]["after"]
            details.append(f"  repair: {after['instances'] - before['instances']:.0f} cells "
                           f"added, setup slow {before['setup_wns_slow']:.1f} -> "
                           f"{after['setup_wns_slow']:.1f} ps, hold fast "
                           f"{before['hold_wns_fast']:.1f} -> {after['hold_wns_fast']:.1f} ps")
        if result["repaired"]:
            details.append(f"  repaired: setup TNS slow {repaired['setup_tns_slow']:.1f} ps, "
                           f"hold TNS fast {repaired['hold_tns_fast']:.1f} ps, "
                           f"{result['repaired']['unconstrained']} unconstrained endpoints")
        else:
            details.append("  own logic has no timed path before or after repair")
        if synthesized:
            details.append(f"  unrepaired: setup slow {synthesized['setup_wns_slow']:.1f} ps "
                           f"(TNS {synthesized['setup_tns_slow']:.1f}), hold fast "
                           f"{synthesized['hold_wns_fast']:.1f} ps "
                           f"(TNS {synthesized['hold_tns_fast']:.1f})")
        for child, count in sorted(result["children"].items()):
            details.append(f"  unit below: {child} x{count}")
        for macro, (count, bits) in sorted(result["macros"].items()):
            details.append(f"  macro {macro}: {count}, {bits} bits")
        details.append(f"  arrays inferred as memories: {result['arrays']}")
        for array in result["large"]:
            details.append(f"  array over {MEMORY_MAX_BITS} bits left as a memory: {array}")
        if result["repaired"]:
            setup = sorted(result["repaired"]["setup"], key=lambda path: path["slack"])
            hold = sorted(result["repaired"]["hold"], key=lambda path: path["slack"])
            details += path_lines("worst setup paths, slow corner, repaired", setup)
            details += path_lines("worst hold paths, fast corner, repaired", hold)
        if synthesized:
            unrepaired = sorted(result["synthesized"]["setup"], key=lambda path: path["slack"])
            details += path_lines("worst setup paths, slow corner, unrepaired", unrepaired)
        if models:
            summary = models["summary"]
            details.append(f"  over unit models: setup slow {summary['setup_wns_slow']:.1f} ps "
                           f"(TNS {summary['setup_tns_slow']:.1f}), hold fast "
                           f"{summary['hold_wns_fast']:.1f} ps (TNS "
                           f"{summary['hold_tns_fast']:.1f}), {models['unconstrained']} "
                           f"unconstrained endpoints")
            details += path_lines("worst setup paths between units, slow corner",
                                  sorted(models["setup"], key=lambda path: path["slack"]))
            details += path_lines("worst hold paths between units, fast corner",
                                  sorted(models["hold"], key=lambda path: path["slack"]))
        details.append("")

    # tol_top over the models of every unit, with the cells of all of them
    top = results.get("tol_top")
    if top and top["models"]:
        summary = top["models"]["summary"]
        try:
            cells, flops, macros = totals("tol_top", results, variants)
            figures = (cells, flops, *macro_figures(macros))
        except ReportError as error:
            failures.append(f"tol_top, all units: {error}")
            figures = ("-", "-", "-", "-")
        verdict = "FAIL" if summary["setup_wns_slow"] < 0 or summary["hold_wns_fast"] < 0 \
            or top["models"]["loops"] else "pass"
        table.append(row("tol_top, all units", 1, *figures, number(summary["setup_wns_slow"]),
                         number(summary["hold_wns_fast"]), "-", "-",
                         f"{top['models']['seconds']:.0f}", f"{top['models']['peak']:.2f}",
                         verdict))
    else:
        failures.append("tol_top, all units: no timing over the unit models")

    # arrays against the bits of their macros
    details.append("Arrays on macros, bits used against macro bits")
    sparse = []
    for name, result in results.items():
        lines, below = array_lines(name, result["memories"])
        details += [f"  {line}" for line in lines]
        sparse += below
    details.append("Arrays on under half of their macro bits")
    details += [f"  {text}" for text in sparse] or ["  none"]
    details.append("")

    # port-to-port combinational paths of every unit
    details.append("Combinational paths from an input port to an output port")
    multiple = []
    for name, result in results.items():
        buses = result["combinational"]
        if not buses:
            details.append(f"  {name}: none")
            continue
        for (start, end), entry in sorted(buses.items()):
            units = unit_names(entry["units"])
            text = (f"  {name}: {start} -> {end}, {entry['bits']} bit pairs"
                    + (f", through {' and '.join(units)}" if units else "")
                    + (f", {entry['untraced']} pairs not traced" if entry["untraced"] else ""))
            details.append(text)
            if entry["most"] >= 2:
                multiple.append(text.strip())
    details.append("Port-to-port paths through two units or more")
    details += [f"  {text}" for text in multiple] or ["  none"]
    details.append("")

    notes = ("Each unit is synthesized once for each parameter set of its instances (inst),\n"
             "with the units below it as black boxes, and repaired and timed alone. Its\n"
             "cells, flops and macros are its own. setup/hold slow/fast are after the\n"
             "repair step, setup/hold syn before it. A unit with units below it is timed\n"
             "again over their timing models (over its units), which times every path\n"
             "between them. tol_top, all units is that timing of tol_top, and its cells,\n"
             "flops and macros include every unit.\n\n")
    text = "\n".join(table) + "\n\n" + notes + "\n".join(details)
    if failures:
        text += "\nFailures\n" + "\n".join(f"  {failure}" for failure in failures) + "\n"
    (out / "summary.txt").write_text(text)
    print(text)
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
