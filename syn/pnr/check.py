#!/usr/bin/env python3
# =============================================================================
# check.py : pass or fail a tol_top layout from the flow's reports
# =============================================================================
"""Read the reports of one OpenROAD flow run and judge it.

Usage: check.py WORK_HOME CONFIG SDC [DESIGN]. DESIGN is tol_top or the unit
laid out (tol_top if left out). Fails on a missing report or section, an
unparsed line in a strictly read report, mocked memories, top parameters
of tol_top or of a reduced unit that did not reach the elaborated design, a
macro type other than the unit's own, a clock other than the SDC's, an
unrouted net, a router DRC violation, negative setup or hold slack at any
corner of the run, or a block not read from the abstract of its final
layout.
"""

import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
TOP = "tol_top"
VARIANT = "base"


class Check:
    def __init__(self):
        self.failures = []
        self.figures = []

    def fail(self, text):
        self.failures.append(text)

    def figure(self, name, value):
        self.figures.append((name, value))


def read(check, path):
    if not path.is_file():
        check.fail(f"missing report {path}")
        return None
    return path.read_text(errors="replace")


# =============================================================================
# Configuration
# =============================================================================

def config_values(config):
    values = {}
    for line in Path(config).read_text().splitlines():
        match = re.match(r"\s*(?:export\s+)?(\w+)\s*\??=\s*(.*?)\s*$", line)
        if match:
            values.setdefault(match.group(1), match.group(2))
    return values


def unit_params(check, values, design):
    """The reduced parameters of the design, empty at the full size.

    tol_top's are the first VERILOG_TOP_PARAMS of the config, a unit's its
    own TOL_PARAMS_ entry.
    """
    name = "VERILOG_TOP_PARAMS" if design == TOP else f"TOL_PARAMS_{design}"
    text = values.get(name)
    if text is None:
        if design == TOP:
            check.fail(f"{name} missing in the config")
        return {}
    words = text.split()
    if not words or len(words) % 2 or not all(word.isdigit() for word in words[1::2]):
        check.fail(f"{name} malformed in the config")
        return {}
    return {key: int(value) for key, value in zip(words[::2], words[1::2])}


def sdc_period(check, sdc):
    text = read(check, Path(sdc))
    if text is None:
        return None
    match = re.search(r"^set\s+clock_period\s+([0-9.]+)\s*$", text, re.M)
    if not match:
        check.fail(f"no clock_period in {sdc}")
        return None
    return float(match.group(1))


# =============================================================================
# Synthesis
# =============================================================================

def expected_arrays(design, params):
    """Flop array shapes that follow from the parameters, None without a rule.

    Each entry is (instance pattern, depth, count or None). Depths are those
    of the RAM wrappers in rtl/ for the given parameters. Arrays on macros
    are not in the log, so a reduced unit's macros are checked by type.
    """
    if design in REDUCED_ARRAYS:
        return REDUCED_ARRAYS[design](params)
    if design != TOP:
        return None
    n, m, w, g, k = (params[key] for key in ("N_MAX", "M_MAX", "W_MAX", "G_MAX", "K_MAX"))
    ncp, words = params["NCP"], params["MSG_WORDS"]
    return [
        (r"u_gkp_llr\.g_group\[\d+\]\.g_half\[\d\]\.u_ram", math.ceil((n + m) / 8), None),
        (r"u_engine_x\.u_graph\.u_tables\.g_row\[\d+\]\.u_ram", 4 * g, ncp),
        (r"u_engine_x\.u_graph\.u_tables\.u_layer", 2 * math.ceil(g * w / 4), 1),
        (r"u_engine_x\.u_graph\.u_tables\.u_cmap", 2 * math.ceil(m / 4), 1),
        (r"u_engine_x\.u_msgmem\.u_msg\.u_ram", words // 2, 1),
        (r"u_commit\.g_mask_type\[0\]\.g_mask_lane\[\d+\]\.u_mask_ram",
         2 * k * math.ceil(n / 64), None),
    ]


# Flop arrays of the reduced units whose depth follows a parameter. Every
# array of tol_vnp, tol_msgmem and tol_commit that grows with the
# parameters is on macros, which are checked by type only.
REDUCED_ARRAYS = {
    "tol_osd":        lambda params: [
        (r"\.u_vars\.u_words/", params["VARS"], 1),
        (r"\.u_seeds\.u_records/", params["VARS"], 1),
        (r"\.u_vars/(meas|index|rel|round|pos|rank)_r$", params["VARS"], 6),
        (r"\.u_checks/(check|round)_r$", params["CHECKS"], 2),
        (r"\.u_elim/pivot_row_r$", params["VARS"], 1),
    ],
    "tol_vnp":        lambda params: [],
    "tol_graph":      lambda params: [(r"u_hazard/predict_r$", params["G_MAX"], 1)],
    "tol_msgmem":     lambda params: [],
    "tol_commit":     lambda params: [],
}

MACRO_CELL = re.compile(r"\b((?:fakeram7|fakeregfile)_\d+x\d+)\b")


def check_synthesis(check, logs, reports, design, params, max_bits, macro_types):
    text = read(check, logs / "1_1_yosys_canonicalize.log")
    if text is not None:
        lines = [line for line in text.splitlines() if line.startswith("tol_array")]
        if "tol_array_end" not in lines:
            check.fail("synthesis log has no array section (SYNTH_CANONICALIZE_TCL not run)")
        arrays = []
        for line in lines:
            if line == "tol_array_end":
                continue
            fields = line.split()
            if len(fields) != 4 or not fields[2].isdigit() or not fields[3].isdigit():
                check.fail(f"unparsed array line in the synthesis log: {line}")
                continue
            arrays.append((fields[1], int(fields[2]), int(fields[3])))
        rules = expected_arrays(design, params) if params else []
        if params and rules is None:
            check.fail(f"no array rule for the reduced unit {design} in check.py")
        if "tol_array_end" in lines and rules:
            for pattern, depth, count in rules:
                found = [a for a in arrays if re.search(pattern, a[0])]
                if not found:
                    check.fail(f"synthesis log: no array matching {pattern}")
                elif any(a[1] != depth for a in found) or (count and len(found) != count):
                    check.fail(f"synthesis log: {pattern} has {len(found)} arrays of depth "
                               f"{sorted({a[1] for a in found})}, expected "
                               f"{count or 'any number'} of depth {depth}")
        over = [a for a in arrays if a[1] * a[2] > max_bits]
        check.figure("arrays over SYNTH_MEMORY_MAX_BITS", len(over))
        for name, depth, width in over:
            print(f"  array over {max_bits} bits: {name} {depth} x {width}")

    mocked = reports / "synth_mocked_memories.txt"
    if mocked.is_file() and mocked.read_text().strip():
        count = sum(1 for line in mocked.read_text().splitlines() if line.endswith(":"))
        check.fail(f"{count} memories were mocked to one row, so the layout is not of the "
                   f"whole design")

    text = read(check, reports / "synth_stat.txt")
    if text is not None:
        match = re.search(r"^\s*(\d+)\s+(?:[0-9.E+-]+\s+)?cells\s*$", text, re.M) \
            or re.search(r"Number of cells:\s+(\d+)", text)
        if not match:
            check.fail("synth_stat.txt has no cell count")
        else:
            check.figure("cells after synthesis", int(match.group(1)))
        match = re.search(rf"Chip area for (?:top )?module '\\?{design}':\s+([0-9.]+)", text)
        if match:
            check.figure("cell area after synthesis (um2)", float(match.group(1)))
        if macro_types is not None:
            found = sorted(set(MACRO_CELL.findall(text)))
            check.figure("macro types after synthesis", " ".join(found) or "none")
            if found != sorted(macro_types):
                check.fail(f"macro types {found or 'none'} differ from the full size's "
                           f"{sorted(macro_types) or 'none'}")


# =============================================================================
# Blocks
# =============================================================================

def check_blocks(check, work, logs, blocks):
    """Every block was read from the abstract of its final layout."""
    text = read(check, logs / "1_1_yosys_canonicalize.log")
    for block in blocks:
        if text is not None:
            match = re.search(rf"^tol_block {block} instances (\d+) parameters \d+$", text, re.M)
            if not match:
                check.fail(f"synthesis log has no block line for {block} (blocks.tcl not run)")
            else:
                check.figure(f"{block} instances", int(match.group(1)))
        abstract = read(check, work.parent / block / "logs" / PLATFORM / block / VARIANT
                        / "generate_abstract.log")
        if abstract is not None and not re.search(r"^load_design 6_final\.odb ", abstract, re.M):
            check.fail(f"the abstract of {block} is not from its final layout")


# =============================================================================
# Routing
# =============================================================================

DRC_LINE = re.compile(r"^(\s*violation type:|\s+srcs:|\s+congestion information:|\s+bbox\s*=|"
                      r"\s+comment:|\s*$)")


def check_routing(check, logs, reports):
    text = read(check, reports / "5_route_drc.rpt")
    if text is not None:
        violations = 0
        for number, line in enumerate(text.splitlines(), 1):
            if not DRC_LINE.match(line):
                check.fail(f"unparsed line {number} in 5_route_drc.rpt: {line.strip()}")
            elif line.lstrip().startswith("violation type:"):
                violations += 1
        check.figure("router DRC violations (5_route_drc.rpt)", violations)
        if violations:
            check.fail(f"{violations} router DRC violations")

    text = read(check, logs / "5_2_route.log")
    if text is not None:
        counts = re.findall(r"Number of violations = (\d+)", text)
        if not counts:
            check.fail("5_2_route.log has no violation count")
        elif int(counts[-1]):
            check.fail(f"detailed router ended with {counts[-1]} violations")


# =============================================================================
# Timing and routing summary per corner
# =============================================================================

CORNER_LINE = re.compile(r"^corner (\w+) (setup|hold) worst_slack (-?[0-9.]+|INF|-INF) "
                         r"tns (-?[0-9.]+)$")


def check_corners(check, reports, corners, period):
    text = read(check, reports / "6_corners.rpt")
    if text is None:
        return
    seen = {}
    clocks = []
    nets = None
    routed = None
    macros = None
    for number, line in enumerate(text.splitlines(), 1):
        match = CORNER_LINE.match(line)
        if match:
            seen[(match.group(1), match.group(2))] = (float(match.group(3)),
                                                      float(match.group(4)))
            continue
        match = re.match(r"^clock (\S+) period ([0-9.]+)$", line)
        if match:
            clocks.append((match.group(1), float(match.group(2))))
            continue
        match = re.match(r"^nets signal (\d+) unrouted (\d+)$", line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        match = re.match(r"^design_is_routed ([01])$", line)
        if match:
            routed = int(match.group(1))
            continue
        match = re.match(r"^instances (\d+)$", line)
        if match:
            check.figure("instances after layout", int(match.group(1)))
            continue
        match = re.match(r"^macros (\d+)$", line)
        if match:
            macros = int(match.group(1))
            continue
        check.fail(f"unparsed line {number} in 6_corners.rpt: {line}")

    if len(clocks) != 1:
        check.fail(f"expected one clock in 6_corners.rpt, found {len(clocks)}")
    elif period is not None and abs(clocks[0][1] - period) > 1e-6:
        check.fail(f"clock period {clocks[0][1]} differs from the SDC's {period}")
    else:
        check.figure("clock period (ps)", clocks[0][1])

    for corner in corners:
        for kind in ("setup", "hold"):
            if (corner, kind) not in seen:
                check.fail(f"no {kind} slack for corner {corner} in 6_corners.rpt")
                continue
            worst, tns = seen[(corner, kind)]
            check.figure(f"{corner} {kind} worst slack (ps)", worst)
            check.figure(f"{corner} {kind} TNS (ps)", tns)
            if worst < 0:
                check.fail(f"negative {kind} slack {worst} ps at corner {corner}")

    if nets is None:
        check.fail("no net count in 6_corners.rpt")
    else:
        check.figure("signal nets", nets[0])
        check.figure("unrouted nets", nets[1])
        if nets[1]:
            check.fail(f"{nets[1]} unrouted nets")
    if macros is None:
        check.fail("no macro count in 6_corners.rpt")
    else:
        check.figure("macros after layout", macros)
    if routed is None:
        check.fail("no design_is_routed line in 6_corners.rpt")
    elif not routed:
        check.fail("design_is_routed reports unrouted nets")


def check_finish(check, reports):
    text = read(check, reports / "6_finish.rpt")
    if text is None:
        return
    for section in ("finish report_worst_slack", "finish report_tns",
                    "finish report_checks -path_delay max",
                    "finish report_checks -path_delay min"):
        if section not in text:
            check.fail(f"6_finish.rpt has no section '{section}'")

    # The flow reports the worst setup slack only. Hold is read per corner
    # from 6_corners.rpt.
    match = re.search(r"^worst slack max (-?[0-9.]+)", text, re.M)
    if not match:
        check.fail("6_finish.rpt has no 'worst slack max' line")
    elif float(match.group(1)) < 0:
        check.fail(f"6_finish.rpt worst slack max is {match.group(1)}")


def check_area(check, logs):
    text = read(check, logs / "6_report.log")
    if text is None:
        return
    match = re.search(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization", text, re.M)
    if not match:
        check.fail("6_report.log has no design area line")
    else:
        check.figure("design area (um2)", float(match.group(1)))
        check.figure("utilization (%)", float(match.group(2)))


def run_figures(check, logs):
    elapsed = 0.0
    peak = 0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\."
                                 r".*?Peak memory: (\d+)KB", log.read_text(errors="replace")):
            hours = int(match.group(1) or 0)
            elapsed += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
            peak = max(peak, int(match.group(4)))
            steps += 1
    if not steps:
        check.fail("no step run times in the flow logs")
        return
    check.figure("flow steps timed", steps)
    check.figure("run time of the steps (min)", round(elapsed / 60, 1))
    check.figure("peak memory of a step (GB)", round(peak / 1024 / 1024, 2))


# =============================================================================
# Main
# =============================================================================

def main():
    if len(sys.argv) not in (4, 5):
        raise SystemExit(__doc__)
    work = Path(sys.argv[1])
    design = sys.argv[4] if len(sys.argv) == 5 else TOP
    values = config_values(sys.argv[2])
    check = Check()
    params = unit_params(check, values, design)
    macro_types = None
    if params and design != TOP:
        if f"TOL_MACRO_TYPES_{design}" not in values:
            check.fail(f"TOL_MACRO_TYPES_{design} missing in the config")
        else:
            macro_types = values[f"TOL_MACRO_TYPES_{design}"].split()
    period = sdc_period(check, sys.argv[3])
    corners = values.get("CORNERS", "").split()
    if not corners:
        check.fail("CORNERS missing in the config")
    logs = work / "logs" / PLATFORM / design / VARIANT
    reports = work / "reports" / PLATFORM / design / VARIANT
    max_bits = int(values.get("SYNTH_MEMORY_MAX_BITS", "4096"))

    check_synthesis(check, logs, reports, design, params, max_bits, macro_types)
    check_blocks(check, work, logs, values.get(f"TOL_BLOCKS_{design}", "").split())
    check_routing(check, logs, reports)
    check_corners(check, reports, corners, period)
    check_finish(check, reports)
    check_area(check, logs)
    run_figures(check, logs)

    print(f"pnr check of {design} in {work}")
    print("  parameters: " + (" ".join(f"{k} {v}" for k, v in params.items()) or "full size"))
    for name, value in check.figures:
        print(f"  {name:<42} {value}")
    for text in check.failures:
        print(f"FAIL: {text}")
    print("pnr check: " + ("FAIL" if check.failures else "PASS"))
    return 1 if check.failures else 0


if __name__ == "__main__":
    sys.exit(main())
