# =============================================================================
# conftest.py : known issues and the coverage record of a suite run
# =============================================================================
"""Every test listed in KNOWN_ISSUES fails on the design as it stands.

It stays in the suite and runs in CI as a strict expected failure, so a fix
shows up as an unexpected pass. The same list is in the README's known-issue
table.

With TOL_COVERAGE=1 a run clears the coverage data of the last one when it
starts, and records its RTL digests, its tests and its exit status in
build/<prefix>/coverage/suite.json, which dv/coverage/report.py reads.
"""

import hashlib
import json
import os
import shutil
import threading
import time
from pathlib import Path

import pytest

import vsim

KNOWN_ISSUES = {}

# A drawn SWAP write in a case that section 9.5 leaves open, a fault of the draw
KNOWN_ISSUES.update({
    "test_top_random.py::test_random_long[1067]":
        "draw collision: a SWAP write at cycle 167580 while window 2 of stream 2 (rounds 5 to 11) "
        "decodes, whose last round closed without a beat at 157367, so section 9.5 leaves its "
        "side of the window open (with TOL_RANDOM_SEEDS of 68 or more), seed 1067",
})

# Files with the longest build and run first, so xdist starts them first. The
# first two go to the two workers of a two-core machine, so the longest
# simulations (test_top_osd) and the other heavy testbench (test_engine)
# lead.
FIRST = ["test_top_osd.py", "test_engine.py", "test_top_collide.py", "test_top_modes.py",
         "test_top.py", "test_top_budget.py", "test_top_osd_edges.py", "test_top_loads.py",
         "test_cover_engine.py", "test_cover_top.py", "test_top_resync.py", "test_budget.py",
         "test_cover_osd.py", "test_frontend_unit.py", "test_msgmem.py", "test_cnp.py",
         "test_csr_unit.py"]


def pytest_collection_modifyitems(config, items):
    for item in items:
        for key, reason in KNOWN_ISSUES.items():
            if item.nodeid.endswith(key):
                item.add_marker(pytest.mark.xfail(reason=reason, strict=True))

    def rank(item):
        name = item.path.name
        return FIRST.index(name) if name in FIRST else len(FIRST)

    items.sort(key=rank)


# =============================================================================
# Coverage record
# =============================================================================
def _controller(config):
    """True in the process that runs the session, not in an xdist worker."""
    return not hasattr(config, "workerinput")


_COUNT = [0]
_STARTED = [time.time()]
_FILE_SECONDS = {}


def _suite_record():
    return vsim.coverage_dir() / "suite.json"


def pytest_configure(config):
    if _controller(config):
        # xdist orders the files by their number of tests unless told not to,
        # which would undo FIRST.
        if hasattr(config.option, "loadscopereorder"):
            config.option.loadscopereorder = False
        _STARTED[0] = time.time()
        _start_heavy_builds(config)
    if not vsim.COVERAGE or not _controller(config):
        return
    folder = vsim.coverage_dir()
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    # RTL as tested, so the report can see an edit made during the run
    digests = {path.name: hashlib.sha256(path.read_bytes()).hexdigest()
               for path in sorted(vsim.RTL.glob("*.sv"))}
    record = {"args": list(config.invocation_params.args), "started": time.time(),
              "rtl": digests, "tests": None, "status": None}
    _suite_record().write_text(json.dumps(record, indent=1))


def pytest_runtest_logreport(report):
    # xdist workers send their reports to the controller, one teardown a test
    if vsim.COVERAGE and report.when == "teardown":
        _COUNT[0] += 1
    name = report.nodeid.split("::")[0]
    _FILE_SECONDS[name] = _FILE_SECONDS.get(name, 0.0) + report.duration


def pytest_sessionfinish(session, exitstatus):
    for thread in _BUILDERS:
        thread.join()
    if not vsim.COVERAGE or not _controller(session.config) or not _suite_record().is_file():
        return
    record = json.loads(_suite_record().read_text())
    record["status"] = int(exitstatus)
    record["finished"] = time.time()
    record["failed"] = session.testsfailed
    record["tests"] = _COUNT[0]
    _suite_record().write_text(json.dumps(record, indent=1))


# =============================================================================
# Heavy testbenches built ahead
# =============================================================================
# Under xdist the controller starts the tb_top and tb_engine builds when the
# session starts, so they run beside the light test files instead of holding
# a worker each while it waits for a build slot. The options are those of
# topenv.build_top and test_engine.binary, so the tests find the builds by
# digest. A failed build here is left to the test that needs it.
_BUILDERS = []


def _selected(config, name):
    """True when the whole of dv/tests or the whole of file name is selected."""
    if config.option.keyword or config.option.markexpr:
        return False
    here = Path(__file__).resolve().parent
    for arg in config.args:
        path = Path(arg).resolve()
        if path == here or path == here / name:
            return True
    return False


def _heavy_builds(config):
    jobs = os.environ.get("TOL_BUILD_JOBS", "2")
    builds = []
    if _selected(config, "test_top.py"):
        top = vsim.testbench_sources("tol_top", "tb_top")
        builds.append(lambda: vsim.build("tb_top", top, "prebuild/top", extra=["-j", jobs]))
    if _selected(config, "test_engine.py"):
        engine = vsim.testbench_sources("tol_engine", "tb_engine")
        for ptype in (0, 1):
            builds.append(lambda ptype=ptype: vsim.build(
                "tb_engine", engine, f"prebuild/engine/type{ptype}", params={"TYPE": ptype}))
    return builds


def _start_heavy_builds(config):
    if not getattr(config.option, "numprocesses", None):
        return

    def build(call):
        try:
            call()
        except Exception as error:  # the test that needs the build reports it
            print(f"build ahead failed, left to the tests: {str(error)[:200]}")

    for call in _heavy_builds(config):
        thread = threading.Thread(target=build, args=(call,), daemon=True)
        thread.start()
        _BUILDERS.append(thread)


# =============================================================================
# Time of the run
# =============================================================================
def pytest_terminal_summary(terminalreporter, config):
    """Time of every test file and of every testbench build of this run."""
    if not _controller(config) or not _FILE_SECONDS:
        return
    write = terminalreporter.write_line
    terminalreporter.section("time per test file")
    for name, seconds in sorted(_FILE_SECONDS.items(), key=lambda item: -item[1]):
        write(f"{seconds:8.0f} s  {name}")
    builds = []
    for done in vsim.CACHE.glob("*/built.json"):
        if done.stat().st_mtime >= _STARTED[0]:
            entry = json.loads(done.read_text())
            builds.append((entry.get("seconds", 0), entry.get("cpu_seconds", 0),
                           done.parent.name, entry["build_name"]))
    if builds:
        terminalreporter.section("testbench builds")
        for seconds, cpu, folder, name in sorted(builds, reverse=True):
            write(f"{seconds:8.0f} s {cpu:8.0f} s cpu  {folder}  ({name})")
