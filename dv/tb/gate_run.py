#!/usr/bin/env python3
# =============================================================================
# gate_run.py : gate-level run of a tol_top netlist against the model
# =============================================================================
"""Build tb_gate over a netlist in Icarus and run one top-level test.

Usage: gate_run.py NETLIST CONFIG OUTDIR. CONFIG is the flow's config.mk,
whose VERILOG_TOP_PARAMS give the size the netlist was synthesized at. The
run reuses the registers-after-reset plan of test_top.py: reads of every
register after reset, writes and read-backs over AXI4-Lite, the interrupt
from beats dropped without a stream, and table port responses. The port
log is replayed on the bit-exact model at the same size and compared.
"""

import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
os.environ.setdefault("TOL_BUILD_PREFIX", "gate")
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import topenv as te  # noqa: E402
import test_top  # noqa: E402
from tolmodel import bitexact as bx  # noqa: E402


def top_params(config):
    """VERILOG_TOP_PARAMS of the flow config as a dict of ints."""
    for line in Path(config).read_text().splitlines():
        match = re.match(r"\s*export\s+VERILOG_TOP_PARAMS\s*=\s*(.*)$", line)
        if match:
            words = match.group(1).split()
            if len(words) % 2:
                break
            return {key: int(value) for key, value in zip(words[::2], words[1::2])}
    raise SystemExit(f"gate: no VERILOG_TOP_PARAMS in {config}")


def cell_models():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise SystemExit("gate: FLOW_HOME is not set")
    folder = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [str(m) for m in models if not m.exists()]
    if missing or len(models) < 2:
        raise SystemExit(f"gate: cell models missing in {folder}")
    return models


def macro_models():
    """The project's own models of the platform RAM macros."""
    listing = ROOT / "rtl" / "tol_macros.f"
    models = [ROOT / line.strip() for line in listing.read_text().splitlines()
              if line.strip() and not line.startswith("//")]
    missing = [str(m) for m in models if not m.exists()]
    if missing or not models:
        raise SystemExit(f"gate: macro models missing: {missing or listing}")
    return models


def build(netlist, out):
    vvp = out / "tb_gate.vvp"
    cmd = ["iverilog", "-g2012", "-s", "tb_gate", "-o", str(vvp),
           str(ROOT / "rtl" / "tol_pkg.sv"), str(ROOT / "dv" / "tb" / "tb_gate.sv"),
           str(netlist)] + [str(m) for m in cell_models() + macro_models()]
    log = out / "build.log"
    with open(log, "w") as handle:
        result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not vvp.exists():
        raise SystemExit(f"gate: iverilog failed, see {log}")
    return vvp


def main():
    if len(sys.argv) != 4:
        raise SystemExit(__doc__)
    netlist = Path(sys.argv[1]).resolve()
    params = top_params(sys.argv[2])
    out = Path(sys.argv[3]).resolve()
    if not netlist.exists():
        raise SystemExit(f"gate: no netlist {netlist}")
    out.mkdir(parents=True, exist_ok=True)

    # model at the netlist's size
    sizes = bx.Sizes(**params)

    class SizedModel(te.TopModel):
        def __init__(self, params=None, **options):
            super().__init__(sizes, **options)

    te.TopModel = SizedModel

    started = time.time()
    vvp = build(netlist, out)
    print(f"gate: built {vvp.name} over {netlist.name} in {time.time() - started:.0f} s")

    plan = test_top.plan_registers_after_reset()
    name = "gate_" + plan.name
    log, seconds, problems = te.simulate(vvp, name, plan.script, plan.beats, plan.bp,
                                         plan.seed, plan.max_cycles, timeout=7200)
    folder = te.RUNS / name
    print(f"gate: simulated {log.done['cycle'] if log.done else '?'} cycles in "
          f"{seconds:.0f} s, log {folder / 'out.txt'}")
    sim_text = (folder / "sim.log").read_text()
    summary = [line for line in sim_text.splitlines() if line.startswith("tb_gate:")]
    if not summary:
        problems.append("no tb_gate summary line in the simulator output")

    outcome = te.evaluate(name, log)
    outcome.sim_seconds = seconds
    outcome.failures[:0] = [f"{name}: {problem}" for problem in problems]
    flushed = outcome.reads(bx.REG_COUNTER0 + 4 * bx.FAULT["FLUSHED"])
    if len(flushed) < 2 or flushed[1][2] != 6:
        outcome.fail(f"FLUSHED reads {flushed[1:2]} after six beats without a stream")

    for line in summary:
        print(line)
    if outcome.failures:
        print(outcome.report())
        print("gate: FAIL")
        return 1
    print(outcome.summary())
    print(f"gate: PASS, {len(log.logged)} register reads, {len(log.reg_writes)} register "
          f"writes, {len(log.table_writes)} table writes and {len(log.table_reads)} table "
          f"reads compared with the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
