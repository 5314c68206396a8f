#!/usr/bin/env python3
"""Sector failure rate of the detector chained into the fixed-point decoder model."""

import argparse
import hashlib
import json
import math
import os
import subprocess
import sys
import time
from pathlib import Path

from fer import ROOT, StudyError, file_digest, rst_table

CODE = "dv/cfg/code_z304_c30.txt"
TARGET_FER = 1e-3
GAP_LIMIT_DB = 0.2
STEP_DB = 0.05
CHAINS = ("fixed", "float", "alike")
CHAIN_NAMES = {
    "fixed": "fixed-point windowed",
    "float": "float full-sector",
    "alike": "fixed-point, sets alike",
}


def nproc():
    return len(os.sched_getaffinity(0))


def build_driver(build_dir):
    command = ["make", "--no-print-directory", "-s", "-f", "dv/model/study.mk",
               "study-det-driver", f"STUDY_BUILD_DIR={build_dir}"]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise StudyError("driver build failed:\n" + result.stdout + result.stderr)
    driver = ROOT / build_dir / "brd_det_study"
    if not driver.is_file():
        raise StudyError(f"driver {driver} was not built")
    return driver


def parse_line(line):
    words = line.split()
    if not words or words[0] != "det" or len(words) % 2 != 1:
        raise StudyError(f"unparsed driver line: {line!r}")
    record = {}
    for key, value in zip(words[1::2], words[2::2]):
        for kind in (int, float, str):
            try:
                record[key] = kind(value)
                break
            except ValueError:
                continue
    return record


class Runner:
    """Runs the driver, or takes the result of an identical earlier run.

    The cache key covers the driver binary, the code table and the arguments,
    so a changed model never reuses an old result.
    """

    def __init__(self, build_dir, threads, seed, log):
        self.threads = threads
        self.seed = seed
        self.log = log
        self.cache_dir = ROOT / build_dir / "cache"
        self.driver = build_driver(build_dir)
        self.seconds = 0.0

    def run(self, chain, snr, sectors, decode=True, **config):
        arguments = ["--chain", chain, "--snr", f"{snr:.4f}", "--sectors", str(sectors),
                     "--seed", str(self.seed)]
        for key in sorted(config):
            arguments += [f"--{key.replace('_', '-')}", str(config[key])]
        if not decode:
            arguments.append("--no-decode")
        key_text = " ".join([file_digest(self.driver), file_digest(ROOT / CODE)] + arguments)
        cache = self.cache_dir / (hashlib.sha256(key_text.encode()).hexdigest()[:24] + ".out")
        if cache.is_file():
            text = cache.read_text()
            note = "cached"
        else:
            start = time.monotonic()
            result = subprocess.run([str(self.driver)] + arguments +
                                    ["--code", CODE, "--threads", str(self.threads)],
                                    cwd=ROOT, capture_output=True, text=True)
            seconds = time.monotonic() - start
            self.seconds += seconds
            if result.returncode != 0:
                raise StudyError(f"driver failed with status {result.returncode}: "
                                 f"{' '.join(arguments)}\n{result.stdout}{result.stderr}")
            text = result.stdout
            self.cache_dir.mkdir(parents=True, exist_ok=True)
            cache.write_text(text)
            note = f"{seconds:.0f} s"
        lines = [line for line in text.splitlines() if line.strip()]
        if len(lines) != 1:
            raise StudyError(f"expected one driver line, got {lines}")
        point = parse_line(lines[0])
        if point["sectors"] != sectors:
            raise StudyError(f"driver ran {point['sectors']} sectors, asked for {sectors}")
        point["fer"] = point["failures"] / sectors
        point["ser"] = point["det_symbol_errors"] / point["symbols"]
        point["ber"] = point["det_bit_errors"] / point["bits"]
        point["average_iterations"] = point["iterations"] / sectors
        self.log(f"  {' '.join(arguments)}: {note}, {point['failures']} failures, "
                 f"SER {point['ser']:.3e}")
        return point


def crossing(points):
    """SNR where log10(FER) crosses the target between adjacent points.

    Returns (snr, None) or (None, the SNR of the next point to run).
    """
    points = sorted(points, key=lambda point: point["snr"])
    above = [point for point in points if point["fer"] >= TARGET_FER]
    below = [point for point in points if point["fer"] < TARGET_FER]
    if not above:
        return None, round(points[0]["snr"] - STEP_DB, 4)
    if not below:
        return None, round(points[-1]["snr"] + STEP_DB, 4)
    low = max(above, key=lambda point: point["snr"])
    later = [point for point in points if point["snr"] > low["snr"]]
    high = later[0]
    if high["failures"] == 0:
        # No slope to a zero rate, so we measure between the two
        if high["snr"] - low["snr"] < 0.02:
            raise StudyError(f"no failures at {high['snr']} dB and no room for a point "
                             "in between, run more sectors")
        return None, round((low["snr"] + high["snr"]) / 2, 4)
    slope = (math.log10(high["fer"]) - math.log10(low["fer"])) / (high["snr"] - low["snr"])
    return low["snr"] + (math.log10(TARGET_FER) - math.log10(low["fer"])) / slope, None


def curve(runner, chain, grid, sectors, extra):
    points = [runner.run(chain, snr, sectors) for snr in grid]
    for added in range(extra + 1):
        snr, next_point = crossing(points)
        if snr is not None:
            return sorted(points, key=lambda point: point["snr"]), snr
        if added == extra:
            break
        runner.log(f"{chain}: 1e-3 not bracketed yet, adding {next_point:.2f} dB")
        points.append(runner.run(chain, next_point, sectors))
    raise StudyError(f"{chain}: a failure rate of 1e-3 is not bracketed by "
                     f"{sorted(point['snr'] for point in points)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sectors", type=int, default=20000)
    parser.add_argument("--fixed-snr", type=float, nargs="+", default=[9.6, 9.65, 9.7],
                        help="starting grid of the fixed chain, extended until 1e-3 is bracketed")
    parser.add_argument("--float-snr", type=float, nargs="+", default=[9.6, 9.65, 9.7])
    parser.add_argument("--alike-snr", type=float, nargs="+", default=[10.0, 10.05, 10.1])
    parser.add_argument("--extra-points", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--threads", type=int, default=nproc())
    parser.add_argument("--build-dir", default="build/study")
    args = parser.parse_args()

    out_dir = ROOT / args.build_dir / "det_fer"
    out_dir.mkdir(parents=True, exist_ok=True)
    log_file = open(out_dir / "det_fer.log", "a")

    def log(text):
        print(text, flush=True)
        log_file.write(text + "\n")
        log_file.flush()

    start = time.monotonic()
    log(f"detector error rate: {args.sectors} sectors a point, {args.threads} threads, "
        f"seed {args.seed}")
    runner = Runner(args.build_dir, args.threads, args.seed, log)
    grids = {"fixed": args.fixed_snr, "float": args.float_snr, "alike": args.alike_snr}
    results = {"sectors": args.sectors, "seed": args.seed, "threads": args.threads}
    crossings = {}
    for chain in CHAINS:
        log(f"{chain} chain")
        points, snr = curve(runner, chain, grids[chain], args.sectors, args.extra_points)
        results[chain] = points
        crossings[chain] = snr
        log(f"{chain}: FER 1e-3 at {snr:.3f} dB")

    gap = crossings["fixed"] - crossings["float"]
    gain = crossings["alike"] - crossings["fixed"]
    elapsed = time.monotonic() - start
    results.update({"crossing": crossings, "gap_db": gap, "gain_db": gain,
                    "run_seconds": elapsed, "driver_seconds": runner.seconds})

    header = ["chain", "SNR (dB)", "failures", "FER", "iterations", "detector SER",
              "detector BER"]
    rows = []
    for chain in CHAINS:
        for point in results[chain]:
            rows.append([chain, f"{point['snr']:.2f}", str(point["failures"]),
                         f"{point['fer']:.2e}", f"{point['average_iterations']:.2f}",
                         f"{point['ser']:.3e}", f"{point['ber']:.3e}"])
    summary = [[CHAIN_NAMES[chain], f"{crossings[chain]:.3f}"] for chain in CHAINS]
    report = [f"{args.sectors} sectors a point, seed {args.seed}", "",
              rst_table(header, rows), "",
              rst_table(["chain", "SNR at FER 1e-3 (dB)"], summary), "",
              f"gap fixed - float {gap:.3f} dB, limit {GAP_LIMIT_DB} dB: "
              + ("met" if gap <= GAP_LIMIT_DB else "MISSED"),
              f"pattern-dependence gain alike - fixed {gain:.3f} dB",
              f"run time {elapsed:.0f} s on {args.threads} threads "
              f"({runner.seconds:.0f} s in new driver runs)"]
    if args.sectors < 20000:
        report.append(f"short run: {args.sectors} sectors a point, against 20,000")
    (out_dir / "results.json").write_text(json.dumps(results, indent=2) + "\n")
    (out_dir / "results.txt").write_text("\n".join(report) + "\n")
    log("\n".join(report))
    return 0 if gap <= GAP_LIMIT_DB else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except StudyError as error:
        print(f"detector error-rate study failed: {error}", file=sys.stderr)
        sys.exit(2)
