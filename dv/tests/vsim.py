# =============================================================================
# vsim.py : Verilator build and run helpers for the tests
# =============================================================================
"""Build a Verilator testbench once per build folder and run it with plusargs."""

import json
import os
import subprocess
import uuid
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build"
RTL = Path(os.environ.get("TOL_RTL_DIR", ROOT / "rtl")).resolve()
TB = ROOT / "dv" / "tb"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall",
    "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
    "-O2", "--threads", "1",
]

# Coverage builds, TOL_COVERAGE=1 only
COVERAGE = os.environ.get("TOL_COVERAGE", "") == "1"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVER_BIND = ROOT / "dv" / "coverage" / "tol_cover.sv"


def filelist(name):
    """Return the source files of rtl/<name>.f, paths relative to the root."""
    sources = []
    for line in (RTL / f"{name}.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            path = Path(line)
            if path.parts and path.parts[0] == "rtl":
                path = RTL.joinpath(*path.parts[1:])
            else:
                path = ROOT / path
            sources.append(str(path))
    return sources


def build(top, sources, build_name, params=None, defines=None, extra=None):
    """Verilate top from sources into build/<build_name>; return the binary path."""
    out = BUILD / os.environ.get("TOL_BUILD_PREFIX", "") / build_name
    out.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "--top-module", top,
           "-Mdir", str(out / "obj"), "-o", str(out / top),
           f"-I{RTL}", f"-I{TB}"]
    for key, value in (params or {}).items():
        cmd.append(f"-G{key}={value}")
    for key, value in (defines or {}).items():
        cmd.append(f"+define+{key}={value}")
    cmd += list(extra or [])
    sources = [str(s) for s in sources]
    # RAM wrappers instantiate the platform macros, modelled in tol_macros.f
    if any(Path(s).name.startswith("tol_ram_") for s in sources):
        sources += [s for s in filelist("tol_macros") if s not in sources]
    cmd += sources
    if COVERAGE:
        cmd[1:1] = COVERAGE_FLAGS
        cmd.append(str(COVER_BIND))
    log = out / "build.log"
    with open(log, "w") as handle:
        result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT,
                                cwd=out, env={**os.environ, "CCACHE_DISABLE": "1"})
    if result.returncode != 0:
        raise RuntimeError(f"verilator build of {top} failed, see {log}:\n"
                           + log.read_text()[-4000:])
    return out / top


def coverage_dir():
    """Return build/<prefix>/coverage, where every coverage run leaves its data."""
    return BUILD / os.environ.get("TOL_BUILD_PREFIX", "") / "coverage"


def _coverage_record(binary, cmd):
    """Name this run's data file and record the run, so a missing file is seen."""
    folder = coverage_dir()
    (folder / "runs").mkdir(parents=True, exist_ok=True)
    name = f"{Path(binary).parent.name}-{uuid.uuid4().hex[:12]}"
    data = folder / f"{name}.dat"
    record = folder / "runs" / f"{name}.json"
    entry = {"binary": str(binary), "data": str(data), "cmd": cmd, "returncode": None}
    record.write_text(json.dumps(entry))
    return data, record, entry


def run(binary, plusargs=None, timeout=900, cwd=None):
    """Run a built testbench; return (returncode, output text)."""
    cmd = [str(binary), "+verilator+seed+1", "+verilator+rand+reset+2"]
    cmd += [f"+{arg}" for arg in (plusargs or [])]
    record = None
    if COVERAGE:
        data, record, entry = _coverage_record(binary, cmd)
        cmd.append(f"+verilator+coverage+file+{data}")
    try:
        result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=timeout, cwd=cwd or binary.parent)
    except subprocess.TimeoutExpired:
        if record is not None:
            entry["returncode"] = "timeout"
            record.write_text(json.dumps(entry))
        raise
    if record is not None:
        entry["returncode"] = result.returncode
        record.write_text(json.dumps(entry))
    return result.returncode, result.stdout
