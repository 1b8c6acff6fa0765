#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : test suite with coverage builds, then the report
# =============================================================================
"""Run the whole test suite with TOL_COVERAGE=1 and report its coverage.

The data of an earlier run is removed first, so every data file in
build/<prefix>/coverage comes from this run. The exit status is non-zero when
the suite fails, when the report finds missing or unparsed data, or when a
figure is below its target.
"""

import hashlib
import json
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import vsim  # noqa: E402

PYTEST = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "-n", "4",
          "--dist", "loadfile", "dv/tests"]


def main():
    folder = vsim.coverage_dir()
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    # RTL as tested, so the report can see an edit made during the run
    digests = {path.name: hashlib.sha256(path.read_bytes()).hexdigest()
               for path in sorted(vsim.RTL.glob("*.sv"))}
    (folder / "rtl.json").write_text(json.dumps(digests, indent=1))

    # test suite
    env = {**os.environ, "TOL_COVERAGE": "1", "PYTHONUNBUFFERED": "1"}
    log = folder / "pytest.log"
    with open(log, "w") as handle:
        process = subprocess.Popen(PYTEST, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True)
        for line in process.stdout:
            sys.stdout.write(line)
            handle.write(line)
        suite = process.wait()
    (folder / "pytest.rc").write_text(f"{suite}\n")

    # report
    report = subprocess.run([sys.executable, str(Path(__file__).parent / "report.py")],
                            cwd=ROOT, env=env)
    if suite != 0:
        print(f"coverage: FAIL, the test suite exited with {suite}, see {log}")
    return 1 if (suite != 0 or report.returncode != 0) else 0


if __name__ == "__main__":
    sys.exit(main())
