#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : test suite with coverage builds, then the report
# =============================================================================
"""Report the coverage of a suite run, running the suite first if asked.

Usage: run_coverage.py [--report-only] [--jobs N]

Without --report-only the whole suite runs here with TOL_COVERAGE=1, as
`make test TOL_COVERAGE=1` runs it. With --report-only the data of the last
such run is reported, which is how CI gets coverage from its one suite run.
The exit status is non-zero when the suite failed or did not finish, when the
report finds missing or unparsed data, or when a figure is below its target.
"""

import argparse
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--report-only", action="store_true")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "4")))
    args = parser.parse_args()
    env = {**os.environ, "TOL_COVERAGE": "1", "PYTHONUNBUFFERED": "1"}

    # test suite, which clears the data of the last run
    suite = 0
    if not args.report_only:
        suite = subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                                "-n", str(args.jobs), "--dist", "loadfile", "--durations=25",
                                "dv/tests"],
                               cwd=ROOT, env=env).returncode

    # report
    report = subprocess.run([sys.executable, str(Path(__file__).parent / "report.py")],
                            cwd=ROOT, env=env)
    if suite != 0:
        print(f"coverage: FAIL, the test suite exited with {suite}")
    return 1 if (suite != 0 or report.returncode != 0) else 0


if __name__ == "__main__":
    sys.exit(main())
