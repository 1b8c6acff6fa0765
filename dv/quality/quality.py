#!/usr/bin/env python3
# =============================================================================
# quality.py : decoding quality against the float64 model
# =============================================================================
"""Engine RTL against the bit-exact model, then the failure-rate sweep."""

import argparse
import math
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import vsim  # noqa: E402
from test_engine import (FAR, Case, binary, compare_windows, program_of,  # noqa: E402
                         records_of)
from tolmodel import codes, compiler, decoder, floatmodel  # noqa: E402

# =============================================================================
# Settings
# =============================================================================
CODE          = "gross"
W             = 12
C             = 6
# Noise point where the float model fails about 1 % of windows, taken from a
# --search run (see the report of that run in the build folder).
SIGMA         = 0.29
WINDOWS       = 20000
RTL_WINDOWS   = 500
TARGET        = 1.25
# The ratio is only judged at the requirement's noise point, so a float rate
# outside this band fails the run and the point must be searched again.
FLOAT_BAND    = (0.0067, 0.015)
CHUNK         = 25

OUT = vsim.BUILD / os.environ.get("TOL_BUILD_PREFIX", "") / "quality"


def say(text, report=None):
    print(text, flush=True)
    if report is not None:
        report.append(text)


# =============================================================================
# RTL match
# =============================================================================
def build_engines():
    return {p: binary(p) for p in (0, 1)}


def run_chunk(job):
    """Run one program of windows through tb_engine; returns the mismatches."""
    binary, name, table, ptype, length, items = job
    case = Case(name=name, code=CODE, w=W, ptype=ptype, length=length,
                windows=len(items), deadline=FAR)
    windows = [(item.prior.astype(np.int64), item.detectors.astype(bool)) for item in items]
    program, reads, _ = program_of(case, table, windows)
    program_path = OUT / f"{name}.prog"
    log_path = OUT / f"{name}.log"
    program_path.write_text(program)

    # cycle watchdog, as in the engine tests
    watchdog = 20_000 + 20_000 * len(windows)
    code, output = vsim.run(binary, [f"program={program_path}", f"log={log_path}",
                                     f"max_cycles={watchdog}"], timeout=7200)
    (OUT / f"{name}.out").write_text(output)
    if code != 0 or "%Error" in output or "Assertion failed" in output:
        return [f"{name}: tb_engine failed ({code}): {output[-500:]}"], []
    lines = [line.split() for line in log_path.read_text().splitlines()]
    if not lines or lines[-1][0] != "END":
        return [f"{name}: log not closed"], []
    done = [line for line in lines if line[0] == "D"]
    bits = [int(line[1], 16) for line in lines if line[0] == "B"]
    if len(done) != len(items) or len(bits) != sum(len(r) for r in reads):
        return [f"{name}: {len(done)} done lines and {len(bits)} readouts"], []

    labels = [f"stream {item.stream} window {item.window} type {ptype}" for item in items]
    errors = compare_windows(table, length, labels, reads, done, bits,
                             lambda index, record: items[index].result)
    timing = [(length, record.finish - record.start, record.stalls, record.iter_len)
              for record in records_of(done)]
    return errors, timing


_REFERENCE = {}


def reference_decode(job):
    """Decode with the block code of the model, from the compiled table."""
    table, item = job
    key = (table.ptype, item.length)
    if key not in _REFERENCE:
        engine = decoder.engine_table_from_compiled(table)
        _REFERENCE[key] = decoder.WindowGraph(engine, item.length)
    decoder.USE_KERNEL = False
    result = decoder.decode(_REFERENCE[key], item.prior, item.detectors,
                            decoder.DecodeConfig())
    same = (np.array_equal(result.state, item.result.state)
            and result.iterations == item.result.iterations
            and result.converged == item.result.converged
            and result.counts == item.result.counts)
    return same


def rtl_match(tables, sigma, count, workers, report):
    started = time.time()
    inputs = []
    floatmodel.compare_failure_rates(count, CODE, sigma, w=W, c=C, tables=tables,
                                     workers=workers, kinds=("int",), inputs=inputs)
    say(f"rtl: {len(inputs)} engine windows from the first {count} sweep windows", report)

    # model paths agree
    with ProcessPoolExecutor(workers) as pool:
        agreed = list(pool.map(reference_decode,
                               [(tables[item.ptype], item) for item in inputs], chunksize=8))
    differ = agreed.count(False)
    say(f"rtl: block code of the model against its kernel: {differ} windows differ", report)

    # engine runs
    binaries = build_engines()
    groups = {}
    for item in inputs:
        groups.setdefault((item.ptype, item.length), []).append(item)
    jobs = []
    for (ptype, length), items in sorted(groups.items()):
        for first in range(0, len(items), CHUNK):
            name = f"type{ptype}_len{length}_{first // CHUNK:03d}"
            jobs.append((binaries[ptype], name, tables[ptype], ptype, length,
                         items[first:first + CHUNK]))
    errors, timing = [], []
    with ThreadPoolExecutor(workers) as pool:
        for chunk_errors, chunk_timing in pool.map(run_chunk, jobs):
            errors += chunk_errors
            timing += chunk_timing
    for line in errors[:20]:
        say(f"rtl: {line}", report)
    full = [entry for entry in timing if entry[0] == W]
    if full:
        say(f"rtl: {len(timing)} windows run, cycles {min(e[1] for e in timing)} to "
            f"{max(e[1] for e in timing)}, iteration length at W {W} "
            f"{sorted({e[3] for e in full})}, stall cycles {sum(e[2] for e in full)}", report)
    matched = not errors and differ == 0 and len(timing) == len(inputs)
    say(f"rtl: {'MATCH' if matched else 'MISMATCH'} on {len(timing)} of {len(inputs)} "
        f"engine windows, {len(errors)} differences, {time.time() - started:.0f} s", report)
    return matched


# =============================================================================
# Failure-rate sweep
# =============================================================================
def sweep(tables, sigma, count, workers, report):
    step = max(1, count // 10)
    marks = {"next": step}

    def progress(result):
        if result.windows >= marks["next"]:
            marks["next"] += step
            print(f"sweep: {result.windows} windows, int {result.failures['int']} "
                  f"float {result.failures['float']}", flush=True)

    result = floatmodel.compare_failure_rates(count, CODE, sigma, w=W, c=C, tables=tables,
                                              workers=workers, progress=progress)
    for kind, name in (("int", "bit-exact"), ("float", "float64")):
        say(f"sweep: {name:9s} failures {result.failures[kind]:5d} of {result.windows} "
            f"rate {result.rate(kind):.5f} unresolved {result.unresolved[kind]} "
            f"unconverged {result.unconverged[kind]}", report)
    low, high = FLOAT_BAND
    at_point = low <= result.rate("float") <= high
    within = result.ratio <= TARGET
    say(f"sweep: ratio {result.ratio:.3f}, target at most {TARGET}, "
        f"{'met' if within else 'NOT met'}", report)
    if not at_point:
        say(f"sweep: float rate outside {low:.4f} to {high:.4f}, sigma {sigma} is not "
            f"the noise point", report)
    say(f"sweep: {result.windows} windows in {result.seconds:.0f} s", report)
    return within and at_point and result.windows == count


# =============================================================================
# Noise-point search
# =============================================================================
def search(tables, sigmas, count, workers, report):
    points = []
    for sigma in sigmas:
        result = floatmodel.compare_failure_rates(count, CODE, sigma, w=W, c=C,
                                                  tables=tables, workers=workers,
                                                  kinds=("float",))
        points.append((sigma, result.rate("float")))
        say(f"search: sigma {sigma:.3f} float failures {result.failures['float']} of "
            f"{result.windows} rate {result.rate('float'):.5f} in {result.seconds:.0f} s",
            report)

    # log-linear interpolation to 1 %
    for (s0, r0), (s1, r1) in zip(points, points[1:]):
        if r0 > 0 and r1 > 0 and min(r0, r1) <= 0.01 <= max(r0, r1) and r0 != r1:
            share = (math.log(0.01) - math.log(r0)) / (math.log(r1) - math.log(r0))
            say(f"search: 1 % at sigma {s0 + share * (s1 - s0):.4f}", report)
            return True
    say("search: 1 % not bracketed", report)
    return False


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sigma", type=float, default=SIGMA)
    parser.add_argument("--windows", type=int, default=WINDOWS)
    parser.add_argument("--rtl-windows", type=int, default=RTL_WINDOWS)
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    parser.add_argument("--search", type=float, nargs="+", metavar="SIGMA")
    parser.add_argument("--search-windows", type=int, default=2000)
    parser.add_argument("--part", choices=("all", "rtl", "sweep"), default="all",
                        help="a run of one part never passes")
    args = parser.parse_args()

    OUT.mkdir(parents=True, exist_ok=True)
    started = time.time()
    report = []
    tables = compiler.compile_pair(codes.get(CODE), w=W, c=C)
    say(f"quality: {CODE}, W {W}, C {C}, reset configuration, {args.workers} workers", report)

    if args.search:
        passed = search(tables, args.search, args.search_windows, args.workers, report)
        name = "search.txt"
    else:
        say(f"quality: sigma {args.sigma}", report)
        matched = swept = False
        if args.part in ("all", "rtl"):
            matched = rtl_match(tables, args.sigma, args.rtl_windows, args.workers, report)
        else:
            say("rtl: not run", report)
        if args.part in ("all", "sweep"):
            swept = sweep(tables, args.sigma, args.windows, args.workers, report)
        else:
            say("sweep: not run", report)
        passed = matched and swept
        name = "report.txt" if args.part == "all" else f"report_{args.part}.txt"
    say(f"quality: {'PASS' if passed else 'FAIL'} in {time.time() - started:.0f} s", report)
    (OUT / name).write_text("\n".join(report) + "\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
