# =============================================================================
# vsim.py : Verilator build and run helpers for the tests
# =============================================================================
"""Build a Verilator testbench once and run it with plusargs.

Builds are kept in build/testbenches under a digest of the Verilator options,
its version and the text of every listed source. A file that Verilator found
by itself in rtl/ or dv/tb is recorded, and the build is made again when its
text changes. A later build()
with the same digest, from any test file, prefix or pytest worker, takes the
binary already there, and concurrent requests for one digest wait on a lock
while the first one builds. The binary is then linked into
build/<prefix>/<build_name>, where the tests have always found it.

The C++ of every build is compiled through ccache, with its cache in
build/ccache, when ccache is on the path (TOL_CCACHE=0 turns it off). A build
without it says so in its log.
"""

import contextlib
import fcntl
import hashlib
import json
import os
import shutil
import subprocess
import time
import uuid
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build"
RTL = Path(os.environ.get("TOL_RTL_DIR", ROOT / "rtl")).resolve()
TB = ROOT / "dv" / "tb"
CACHE = BUILD / "testbenches"
PREFIX = os.environ.get("TOL_BUILD_PREFIX", "")

# The generated code is compiled at -O1, not Verilator's -Os: -Os takes five
# times as long on the multi-megabyte functions of tb_engine and tb_top.
# Functions are split at 1,000 statements, which cut the compile of a cold
# tb_engine coverage build from 429 to 250 processor seconds with the same
# run time. Every generated file is compiled on its own (--output-groups 0),
# because Verilator's default joins them into one file per build job. The
# joined files change with the job count and with any change to the design,
# so ccache could reuse none of them, and the largest one held up the whole
# build.
# The Verilator runtime is compiled at -O3 instead of -Os (OPT_GLOBAL). Every
# assertion calls VerilatedContext::assertCtlGet out of line on each
# evaluation, and at -Os its mask loop is not unrolled, which took a quarter
# of a tb_top run. The runtime files are the same in every build, so ccache
# compiles them once.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall",
    "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
    "-O2", "--threads", "1", "--output-groups", "0", "--output-split-cfuncs", "1000",
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O3",
]

# Options that change how a build runs, not what it builds
BUILD_ONLY = {"-j", "--build-jobs"}

# Include folders, searched by `include and hashed with the sources
INCLUDE_DIRS = [RTL, TB]

# Simulation-only file lists of rtl/, added to every testbench that exists
SIM_LISTS = ["tol_macros"]

# These builds need about a gigabyte each, so at most TOL_HEAVY_BUILDS of them
# (default 1, 0 for no limit) run at once from one build folder.
HEAVY_TOPS = {"tb_top", "tb_engine"}

# Coverage builds, TOL_COVERAGE=1 only. The report covers rtl/ alone, so the
# testbenches and the macro models get no line counters (COVER_OFF).
COVERAGE = os.environ.get("TOL_COVERAGE", "") == "1"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVER_BIND = ROOT / "dv" / "coverage" / "tol_cover.sv"
COVER_OFF = ROOT / "dv" / "coverage" / "tb_off.vlt"

# Left beside a plain build made during a coverage run
PLAIN_MARK = "plain-build"

# Coverage runs get four times the wall-clock limit of a plain run. A tb_top
# coverage run measured only about 1.15 times as slow as a plain one, and the
# rest of the margin is for a loaded machine.
COVERAGE_SLOWDOWN = 4

# Compiler cache, shared by every build of this build folder
CCACHE_DIR = BUILD / "ccache"
CCACHE_SIZE = "20G"


def out_dir(build_name):
    """Return build/<prefix>/<build_name>, the folder of a test's own files."""
    return BUILD / PREFIX / build_name


# =============================================================================
# File lists
# =============================================================================
def _source_path(text, base):
    path = Path(text)
    if path.is_absolute():
        return path
    if path.parts and path.parts[0] == "rtl":
        return RTL.joinpath(*path.parts[1:])
    return base / path


def filelist(name):
    """Return the source files of rtl/<name>.f, paths relative to the root.

    A line `-f other.f` (or -F) reads that list in its place, and `+` options
    such as +incdir+ are skipped.
    """
    path = Path(name)
    if path.suffix != ".f":
        path = RTL / f"{name}.f"
    elif not path.is_absolute():
        path = RTL / path
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            nested = _source_path(line[3:].strip(), ROOT)
            sources += [item for item in filelist(str(nested)) if item not in sources]
        elif not line.startswith("-"):
            sources.append(str(_source_path(line, ROOT)))
    return sources


def testbench_sources(name, testbench):
    """Return the sources of rtl/<name>.f followed by dv/tb/<testbench>.sv."""
    return filelist(name) + [str(TB / f"{testbench}.sv")]


def sim_sources():
    """Sources of the simulation-only lists in SIM_LISTS that exist."""
    sources = []
    for name in SIM_LISTS:
        if (RTL / f"{name}.f").is_file():
            sources += filelist(name)
    return sources


# =============================================================================
# Build
# =============================================================================
def _file_digest(path):
    return hashlib.sha256(Path(path).read_bytes()).hexdigest()


_VERSION = []


def _build_key(options, sources, coverage):
    """Digest of what the build makes: options, version and source text."""
    if not _VERSION:
        result = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
        _VERSION.append(result.stdout)
    digest = hashlib.sha256(_VERSION[0].encode())
    skip = False
    for token in options:
        if skip:
            skip = False
            continue
        if token in BUILD_ONLY:
            skip = True
            continue
        digest.update(token.encode() + b"\0")
    for source in sources:
        # coverage points name their file, so a coverage build keeps its paths
        name = str(source) if coverage else Path(source).name
        digest.update(f"{name}:{_file_digest(source)}\0".encode())
    return digest.hexdigest()[:20]


def _read_files(obj, top, sources):
    """Files Verilator read beyond the listed sources, found in the include folders."""
    listed = {Path(s).resolve() for s in sources}
    depend = obj / f"V{top}__ver.d"
    found = {}
    for word in depend.read_text().split():
        path = (obj / word.rstrip(":")).resolve() if word.rstrip(":") else None
        if path is None or path in listed or not path.is_file():
            continue
        if any(folder.resolve() == path.parent for folder in INCLUDE_DIRS):
            found[path.name] = _file_digest(path)
    return found


def _current(read):
    """True when every file recorded by _read_files still has its text."""
    for name, digest in read.items():
        paths = [folder / name for folder in INCLUDE_DIRS if (folder / name).is_file()]
        if not paths or _file_digest(paths[0]) != digest:
            return False
    return True


@contextlib.contextmanager
def _heavy_slot(top):
    """Hold one of TOL_HEAVY_BUILDS slot locks while a heavy testbench builds."""
    slots = int(os.environ.get("TOL_HEAVY_BUILDS", "1") or 0)
    if top not in HEAVY_TOPS or slots <= 0:
        yield
        return
    while True:
        for index in range(slots):
            handle = open(CACHE / f"heavy-{index}.lock", "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            try:
                yield
            finally:
                handle.close()
            return
        time.sleep(2)


def _ccache_used():
    return os.environ.get("TOL_CCACHE", "1") != "0" and shutil.which("ccache") is not None


def _cached_marker(top, coverage):
    return CACHE / f"{top}-{'coverage' if coverage else 'plain'}.cached"


@contextlib.contextmanager
def _first_build(top, coverage):
    """Hold other builds of top back until one of them is in the compiler cache.

    Builds of one testbench with other parameters or from a mutant's copy share
    most of their generated files, and two cold builds at once would both
    compile all of them.
    """
    if not _ccache_used() or _cached_marker(top, coverage).is_file():
        yield
        return
    with open(_cached_marker(top, coverage).with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if _cached_marker(top, coverage).is_file():
            fcntl.flock(lock, fcntl.LOCK_UN)
        yield


def _link_sources(obj, sources):
    """Link rtl and tb into obj; return the sources named through the links.

    Verilator runs in obj, so its code names rtl/tol_x.sv for every copy of
    rtl/. The assertion messages of the generated C++ hold these names, and
    with absolute paths about half the files of tb_top differ from one copy of
    rtl/ to the next, so a mutant's build would miss the cache on them.
    """
    links = {"rtl": RTL, "tb": TB.resolve()}
    for name, folder in links.items():
        (obj / name).symlink_to(folder, target_is_directory=True)
    named = []
    for source in sources:
        path = Path(os.path.abspath(source))
        for name, folder in links.items():
            if folder in path.parents:
                named.append(f"{name}/{path.relative_to(folder).as_posix()}")
                break
        else:
            named.append(str(path))
    return named


def _compile_env(log):
    """Environment of the C++ compile: ccache when found, otherwise a note in the log."""
    env = {**os.environ}
    if _ccache_used():
        env.pop("CCACHE_DISABLE", None)
        env.update({"OBJCACHE": "ccache", "CCACHE_DIR": str(CCACHE_DIR),
                    "CCACHE_MAXSIZE": CCACHE_SIZE})
        log.write(f"compiling through ccache, cache {CCACHE_DIR}\n")
    else:
        env.update({"OBJCACHE": "", "CCACHE_DISABLE": "1"})
        reason = "off (TOL_CCACHE=0)" if shutil.which("ccache") else "not found"
        log.write(f"ccache {reason}, compiling without it\n")
    log.flush()
    return env


def _run_counted(cmd, log, cwd, env):
    """Run a build; return its exit code and the processor seconds of its processes."""
    process = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, cwd=cwd, env=env)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def _install(binary, target):
    """Link (or copy) the cached binary to target, replacing it atomically."""
    temporary = target.with_name(f".{target.name}.{uuid.uuid4().hex[:8]}")
    try:
        os.link(binary, temporary)
    except OSError:
        shutil.copy2(binary, temporary)
    os.replace(temporary, target)


def build(top, sources, build_name, params=None, defines=None, extra=None, coverage=None):
    """Verilate top from sources, or reuse that build; return the binary path.

    The binary is placed in build/<prefix>/<build_name>. coverage=False makes
    a plain build even with TOL_COVERAGE=1, and its runs record no coverage.
    """
    coverage = COVERAGE if coverage is None else (COVERAGE and coverage)
    sources = [str(s) for s in sources]
    sources += [s for s in sim_sources() if s not in sources]
    if coverage:
        sources = [str(COVER_OFF), *sources, str(COVER_BIND)]
    options = [*VERILATOR_FLAGS, "--top-module", top]
    if coverage:
        options = [*COVERAGE_FLAGS, *options]
    for key, value in (params or {}).items():
        options.append(f"-G{key}={value}")
    for key, value in (defines or {}).items():
        options.append(f"+define+{key}={value}")
    options += [str(item) for item in (extra or [])]
    if not BUILD_ONLY & set(options):
        options += ["--build-jobs", os.environ.get("TOL_BUILD_JOBS", "2")]

    key = _build_key(options, sources, coverage)
    entry = CACHE / f"{top}-{key}"
    CACHE.mkdir(parents=True, exist_ok=True)
    with open(CACHE / f"{top}-{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        done = entry / "built.json"
        if not done.is_file() or not _current(json.loads(done.read_text())["read"]):
            if entry.exists():
                shutil.rmtree(entry)
            obj = entry / "obj"
            obj.mkdir(parents=True)

            # coverage points name their file, so a coverage build keeps its paths
            if coverage:
                named = [*sources, f"-I{RTL}", f"-I{TB}"]
            else:
                named = [*_link_sources(obj, sources), "-Irtl", "-Itb"]
            cmd = ["verilator", *options, "-Mdir", ".", "-o", str(entry / top), *named]
            log = entry / "build.log"
            with _first_build(top, coverage), _heavy_slot(top), open(log, "w") as handle:
                env = _compile_env(handle)
                started = time.time()
                returncode, cpu = _run_counted(cmd, handle, obj, env)
                seconds = time.time() - started
                handle.write(f"build took {seconds:.0f} s, {cpu:.0f} s of processor time\n")
            if returncode != 0:
                text = log.read_text()
                failed = entry.with_name(entry.name + ".failed.log")
                failed.write_text(text)
                shutil.rmtree(entry)
                raise RuntimeError(f"verilator build of {top} failed, see {failed}:\n"
                                   + text[-4000:])
            # the objects are not needed again, the binary and its log are kept
            read = _read_files(obj, top, sources)
            shutil.rmtree(obj)
            _cached_marker(top, coverage).touch()
            done.write_text(json.dumps({"top": top, "build_name": build_name, "cmd": cmd,
                                        "read": read, "seconds": round(seconds),
                                        "cpu_seconds": round(cpu)}, indent=1))

    out = out_dir(build_name)
    out.mkdir(parents=True, exist_ok=True)
    _install(entry / top, out / top)
    plain = out / PLAIN_MARK
    if COVERAGE and not coverage:
        plain.touch()
    elif plain.exists():
        plain.unlink()
    (out / "build.log").write_text(f"testbench {entry.name}\n"
                                   + (entry / "build.log").read_text())
    return out / top


# =============================================================================
# Run
# =============================================================================
def coverage_dir():
    """Return build/<prefix>/coverage, where every coverage run leaves its data."""
    return BUILD / PREFIX / "coverage"


def _coverage_record(binary, cmd, expect_failure):
    """Name this run's data file and record the run, so a missing file is seen."""
    folder = coverage_dir()
    (folder / "runs").mkdir(parents=True, exist_ok=True)
    name = f"{Path(binary).parent.name}-{uuid.uuid4().hex[:12]}"
    data = folder / f"{name}.dat"
    record = folder / "runs" / f"{name}.json"
    entry = {"binary": str(binary), "data": str(data), "cmd": cmd, "returncode": None,
             "expect_failure": expect_failure}
    record.write_text(json.dumps(entry))
    return data, record, entry


def run(binary, plusargs=None, timeout=900, cwd=None, seed=1, expect_failure=False):
    """Run a built testbench; return (returncode, output text).

    seed is the Verilator seed of the random initial state. Every run of a
    testbench must come through here, so a coverage run records its data.
    expect_failure marks a run that its test requires to stop on an error, or
    the run of a known issue that stops on a design assertion.
    Verilator writes no coverage data when a run stops that way, and the
    report accepts the missing file only for such a run that exited non-zero.
    """
    cmd = [str(binary), f"+verilator+seed+{int(seed)}", "+verilator+rand+reset+2"]
    cmd += [f"+{arg}" for arg in (plusargs or [])]
    record = None
    if COVERAGE and not (Path(binary).parent / PLAIN_MARK).exists():
        timeout *= COVERAGE_SLOWDOWN
        data, record, entry = _coverage_record(binary, cmd, expect_failure)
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
