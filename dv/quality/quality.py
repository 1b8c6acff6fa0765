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
from tolmodel import codes, compiler, decoder, floatmodel, osd  # noqa: E402

# =============================================================================
# Settings
# =============================================================================
CODE          = "gross"
W             = 12
C             = 6
# Noise points where the float model fails about 1 % of windows, taken from
# --search runs (reported in the build folder), with OSD enabled and clear.
SIGMA         = {True: 0.294, False: 0.29}
WINDOWS       = 20000
RTL_WINDOWS   = 500
TARGET        = 1.25
# The ratio is only judged at the requirement's noise point, so a float rate
# outside this band fails the run and the point must be searched again.
FLOAT_BAND    = (0.0067, 0.015)
CHUNK         = 25
STREAM_ROUNDS = 302

OUT = vsim.BUILD / os.environ.get("TOL_BUILD_PREFIX", "") / "quality"


def say(text, report=None):
    print(text, flush=True)
    if report is not None:
        report.append(text)


def config_of(enabled):
    return decoder.DecodeConfig(osd=enabled)


def commit_of(length):
    return C if length == W else length


# =============================================================================
# RTL match
# =============================================================================
def build_engines():
    return {p: binary(p) for p in (0, 1)}


def osd_fields(result):
    return result.osd.fields if result.osd is not None else (0, 0, 0, 0)


def run_chunk(job):
    """Run one program of windows through tb_engine; returns the mismatches."""
    binary, name, table, ptype, length, items, enabled = job
    case = Case(name=name, code=CODE, w=W, ptype=ptype, length=length,
                windows=len(items), deadline=FAR)
    windows = [(item.prior.astype(np.int64), item.detectors.astype(bool)) for item in items]
    program, reads, _ = program_of(case, table, windows)
    program_path = OUT / f"{name}.prog"
    log_path = OUT / f"{name}.log"
    program_path.write_text(program)

    # cycle watchdog, as in the engine tests
    watchdog = 20_000 + 20_000 * len(windows)
    plusargs = [f"program={program_path}", f"log={log_path}", f"max_cycles={watchdog}"]
    if enabled:
        plusargs.append("osd=1")
    code, output = vsim.run(binary, plusargs, timeout=7200)
    (OUT / f"{name}.out").write_text(output)
    if code != 0 or "%Error" in output or "Assertion failed" in output:
        return [f"{name}: tb_engine failed ({code}): {output[-500:]}"], []
    lines = [line.split() for line in log_path.read_text().splitlines()]
    if not lines or lines[-1][0] != "END":
        return [f"{name}: log not closed"], []
    done = [line for line in lines if line[0] == "D"]
    outcomes = [tuple(map(int, line[1:])) for line in lines if line[0] == "O"]
    bits = [int(line[1], 16) for line in lines if line[0] == "B"]
    if len(done) != len(items) or len(bits) != sum(len(r) for r in reads):
        return [f"{name}: {len(done)} done lines and {len(bits)} readouts"], []
    if len(outcomes) != (len(items) if enabled else 0):
        return [f"{name}: {len(outcomes)} OSD lines for {len(items)} windows"], []

    labels = [f"stream {item.stream} window {item.window} type {ptype}" for item in items]
    errors = compare_windows(table, length, labels, reads, done, bits,
                             lambda index, record: items[index].result)
    for label, item, seen in zip(labels, items, outcomes):
        if seen != osd_fields(item.result):
            errors.append(f"{label}: OSD fields {seen}, model {osd_fields(item.result)}")
    timing = [(length, record.finish - record.start, record.stalls, record.iter_len)
              for record in records_of(done)]
    return errors, timing


_REFERENCE = {}


def reference_decode(job):
    """Decode with the block code of the model, from the compiled table."""
    table, item, enabled = job
    key = (table.ptype, item.length)
    if key not in _REFERENCE:
        engine = decoder.engine_table_from_compiled(table)
        _REFERENCE[key] = decoder.WindowGraph(engine, item.length)
    decoder.USE_KERNEL = False
    result = decoder.decode(_REFERENCE[key], item.prior, item.detectors,
                            config_of(enabled))
    if enabled:
        osd.post_process(_REFERENCE[key], result, item.detectors, commit_of(item.length),
                         osd.columns_of_h(table.h))
    same = (np.array_equal(result.state, item.result.state)
            and result.iterations == item.result.iterations
            and result.converged == item.result.converged
            and result.counts == item.result.counts
            and osd_fields(result) == osd_fields(item.result))
    return same


def rtl_match(tables, enabled, sigma, count, start, workers, report):
    started = time.time()
    inputs = []
    floatmodel.compare_failure_rates(count, CODE, sigma, config=config_of(enabled), w=W,
                                     c=C, tables=tables, workers=workers, kinds=("int",),
                                     inputs=inputs)
    per_stream = len(floatmodel.window_plan(STREAM_ROUNDS, W, C))
    inputs = [item for item in inputs if item.stream * per_stream + item.window >= start]
    say(f"rtl: {len(inputs)} engine windows from sweep windows {start} to {count - 1}", report)
    if enabled:
        ran = [item for item in inputs if item.result.osd is not None and item.result.osd.ran]
        corrected = sum(item.result.osd.corrected for item in ran)
        say(f"rtl: OSD ran in {len(ran)} of them and corrected {corrected}", report)

    # model paths agree
    with ProcessPoolExecutor(workers) as pool:
        agreed = list(pool.map(reference_decode,
                               [(tables[item.ptype], item, enabled) for item in inputs],
                               chunksize=8))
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
            chunk = items[first:first + CHUNK]
            name = f"type{ptype}_stream{chunk[0].stream:03d}_window{chunk[0].window:02d}"
            jobs.append((binaries[ptype], name, tables[ptype], ptype, length, chunk, enabled))

    # sweep order, so a run cut short has covered the first windows of both types
    jobs.sort(key=lambda job: (job[5][0].stream, job[5][0].window, job[3]))
    errors, timing = [], []
    with ThreadPoolExecutor(workers) as pool:
        for chunk_errors, chunk_timing in pool.map(run_chunk, jobs):
            for line in chunk_errors:
                print(f"rtl: {line}", flush=True)
            errors += chunk_errors
            timing += chunk_timing
            print(f"rtl: {len(timing)} of {len(inputs)} windows run, {len(errors)} "
                  f"differences, {time.time() - started:.0f} s", flush=True)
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
def model_rates(tables, enabled, sigma, count, workers, report):
    step = max(1, count // 10)
    marks = {"next": step}
    state = "on" if enabled else "off"

    def progress(result):
        if result.windows >= marks["next"]:
            marks["next"] += step
            print(f"sweep: OSD {state}, {result.windows} windows, int "
                  f"{result.failures['int']} float {result.failures['float']}", flush=True)

    result = floatmodel.compare_failure_rates(count, CODE, sigma, config=config_of(enabled),
                                              w=W, c=C, tables=tables, workers=workers,
                                              progress=progress)
    for kind, name in (("int", "bit-exact"), ("float", "float64")):
        say(f"sweep: OSD {state:3s} {name:9s} failures {result.failures[kind]:5d} of "
            f"{result.windows} rate {result.rate(kind):.5f} unresolved "
            f"{result.unresolved[kind]} unconverged {result.unconverged[kind]}", report)
    say(f"sweep: OSD {state}, ratio {result.ratio:.3f}, {result.windows} windows in "
        f"{result.seconds:.0f} s", report)
    return result


def sweep(tables, enabled, sigma, count, workers, report):
    result = model_rates(tables, enabled, sigma, count, workers, report)
    low, high = FLOAT_BAND
    at_point = low <= result.rate("float") <= high
    within = result.ratio <= TARGET
    say(f"sweep: ratio {result.ratio:.3f}, target at most {TARGET}, "
        f"{'met' if within else 'NOT met'}", report)
    if not at_point:
        say(f"sweep: float rate outside {low:.4f} to {high:.4f}, sigma {sigma} is not "
            f"the noise point", report)
    return within and at_point and result.windows == count


def beside(tables, enabled, sigma, count, workers, report, models=True):
    """Rates without a target: the other OSD setting and the ldpc package."""
    if models:
        model_rates(tables, not enabled, sigma, count, workers, report)
    import bplsd

    step = max(1, count // 10)
    marks = {"next": step}

    def progress(windows, failures, unresolved, unconverged):
        if windows >= marks["next"]:
            marks["next"] += step
            print(f"beside: ldpc, {windows} windows, {failures} failures", flush=True)

    windows, failures, unresolved, unconverged, seconds = bplsd.failure_rate(
        count, CODE, tables, sigma, W, C, workers, progress)
    say(f"beside: ldpc BpLsdDecoder failures {failures:5d} of {windows} rate "
        f"{failures / windows:.5f} unresolved {unresolved} BP unconverged {unconverged}, "
        f"{seconds:.0f} s", report)
    return windows == count


# =============================================================================
# Noise-point search
# =============================================================================
def search(tables, enabled, sigmas, count, workers, report):
    points = []
    for sigma in sigmas:
        result = floatmodel.compare_failure_rates(count, CODE, sigma, config=config_of(enabled),
                                                  w=W, c=C, tables=tables, workers=workers,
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
    parser.add_argument("--osd", type=int, choices=(0, 1), default=1,
                        help="CFG_ALGO.OSD of the run, 1 for the target")
    parser.add_argument("--sigma", type=float)
    parser.add_argument("--windows", type=int, default=WINDOWS)
    parser.add_argument("--rtl-windows", type=int, default=RTL_WINDOWS)
    parser.add_argument("--rtl-from", type=int, default=0,
                        help="first sweep window run on the RTL, for a run in parts")
    parser.add_argument("--beside-windows", type=int)
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    parser.add_argument("--search", type=float, nargs="+", metavar="SIGMA")
    parser.add_argument("--search-windows", type=int, default=2000)
    parser.add_argument("--part", choices=("all", "rtl", "sweep", "beside", "ldpc"),
                        default="all",
                        help="a run of one part never passes")
    args = parser.parse_args()
    enabled = bool(args.osd)
    sigma = SIGMA[enabled] if args.sigma is None else args.sigma
    beside_windows = args.windows if args.beside_windows is None else args.beside_windows

    OUT.mkdir(parents=True, exist_ok=True)
    started = time.time()
    report = []
    if args.part in ("all", "beside", "ldpc") and not args.search:
        try:
            import ldpc  # noqa: F401
        except ImportError as error:
            say(f"quality: FAIL, the ldpc package is missing ({error})", report)
            return 1
    tables = compiler.compile_pair(codes.get(CODE), w=W, c=C)
    say(f"quality: {CODE}, W {W}, C {C}, reset configuration with OSD "
        f"{'enabled' if enabled else 'clear'}, {args.workers} workers", report)

    suffix = "" if enabled else "_osd0"
    if args.search:
        passed = search(tables, enabled, args.search, args.search_windows, args.workers,
                        report)
        name = f"search{suffix}.txt"
    else:
        say(f"quality: sigma {sigma}", report)
        matched = swept = listed = False
        if args.part in ("all", "rtl"):
            matched = rtl_match(tables, enabled, sigma, args.rtl_windows, args.rtl_from,
                                args.workers, report)
        else:
            say("rtl: not run", report)
        if args.part in ("all", "sweep"):
            swept = sweep(tables, enabled, sigma, args.windows, args.workers, report)
        else:
            say("sweep: not run", report)
        if args.part in ("all", "beside", "ldpc"):
            listed = beside(tables, enabled, sigma, beside_windows, args.workers, report,
                            models=args.part != "ldpc")
        else:
            say("beside: not run", report)
        passed = matched and swept and listed and args.part == "all" and args.rtl_from == 0
        name = f"report{suffix}.txt" if args.part == "all" \
            else f"report{suffix}_{args.part}{args.rtl_from or ''}.txt"
    say(f"quality: {'PASS' if passed else 'FAIL'} in {time.time() - started:.0f} s", report)
    (OUT / name).write_text("\n".join(report) + "\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
