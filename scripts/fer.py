#!/usr/bin/env python3
"""Sector failure rate of the fixed-point model against the float model."""

import argparse
import hashlib
import json
import math
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CODE = "dv/cfg/code_z304_c30.txt"
TARGET_FER = 1e-3
GAP_LIMIT_DB = 0.2
STEP_DB = 0.05


class StudyError(Exception):
    pass


def default_threads():
    """Every core but one."""
    return max(1, len(os.sched_getaffinity(0)) - 1)


def build_driver(build_dir):
    command = ["make", "--no-print-directory", "-s", "-f", "dv/model/study.mk",
               "study-driver", f"STUDY_BUILD_DIR={build_dir}"]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise StudyError("driver build failed:\n" + result.stdout + result.stderr)
    driver = ROOT / build_dir / "brd_study"
    if not driver.is_file():
        raise StudyError(f"driver {driver} was not built")
    return driver


def parse_line(line):
    """One driver line: a record name, then key and value pairs."""
    words = line.split()
    if not words or words[0] not in ("fer", "wordlength", "c2v") or len(words) % 2 != 1:
        raise StudyError(f"unparsed driver line: {line!r}")
    record = {"record": words[0]}
    for key, value in zip(words[1::2], words[2::2]):
        try:
            record[key] = int(value)
        except ValueError:
            try:
                record[key] = float(value)
            except ValueError:
                record[key] = value
    return record


def file_digest(path):
    return hashlib.sha256(Path(path).read_bytes()).hexdigest()


def run_driver(driver, arguments, cache_dir, log):
    """Runs the driver once, or takes the result of an identical earlier run.

    The cache key covers the driver binary, the code table and the arguments,
    so a changed model never reuses an old result.
    """
    key_text = " ".join([file_digest(driver), file_digest(ROOT / CODE)] + arguments)
    key = hashlib.sha256(key_text.encode()).hexdigest()[:24]
    cache = cache_dir / f"{key}.out"
    if cache.is_file():
        text = cache.read_text()
        seconds = None
    else:
        start = time.monotonic()
        result = subprocess.run([str(driver)] + arguments + ["--code", CODE], cwd=ROOT,
                                capture_output=True, text=True)
        seconds = time.monotonic() - start
        if result.returncode != 0:
            raise StudyError(f"driver failed with status {result.returncode}: "
                             f"{' '.join(arguments)}\n{result.stdout}{result.stderr}")
        text = result.stdout
        cache_dir.mkdir(parents=True, exist_ok=True)
        cache.write_text(text)
    records = [parse_line(line) for line in text.splitlines() if line.strip()]
    if not records:
        raise StudyError(f"driver printed nothing: {' '.join(arguments)}")
    note = "cached" if seconds is None else f"{seconds:.0f} s"
    log(f"  {' '.join(arguments)}: {note}")
    return records, seconds


class Runner:
    def __init__(self, args, log):
        self.args = args
        self.log = log
        self.build_dir = Path(args.build_dir)
        self.cache_dir = ROOT / self.build_dir / "cache"
        self.driver = build_driver(self.build_dir)

    def fer(self, mode, ebn0, sectors, offset, qscale, w_m=6, app_width=None):
        if mode == "float":
            # The float decoder takes unquantized reliabilities and no fill
            offset, qscale = 0, 2.0
        arguments = ["fer", "--mode", mode, "--ebn0", f"{ebn0:.4f}", "--sectors", str(sectors),
                     "--offset", str(offset), "--qscale", f"{qscale:g}", "--nm", "6",
                     "--wm", str(w_m), "--limit", str(self.args.limit),
                     "--seed", str(self.args.seed), "--threads", str(self.args.threads)]
        if app_width is not None and app_width != w_m + 2:
            arguments += ["--app-width", str(app_width)]
        records, seconds = run_driver(self.driver, arguments, self.cache_dir, self.log)
        if len(records) != 1 or records[0]["record"] != "fer":
            raise StudyError(f"expected one fer line, got {records}")
        point = records[0]
        if point["sectors"] != sectors:
            raise StudyError(f"driver ran {point['sectors']} sectors, asked for {sectors}")
        point["fer"] = point["failures"] / sectors
        point["average_iterations"] = point["iterations"] / sectors
        point["seconds"] = seconds
        return point


def crossing(points):
    """Eb/N0 where log10(FER) crosses the target, between adjacent points.

    Returns (ebn0, None) or (None, the Eb/N0 of the next point to run).
    """
    points = sorted(points, key=lambda point: point["ebn0"])
    above = [point for point in points if point["fer"] >= TARGET_FER]
    below = [point for point in points if point["fer"] < TARGET_FER]
    if not above:
        return None, points[0]["ebn0"] - STEP_DB
    if not below:
        return None, points[-1]["ebn0"] + STEP_DB
    low = max(above, key=lambda point: point["ebn0"])
    later = [point for point in points if point["ebn0"] > low["ebn0"]]
    if not later:
        return None, low["ebn0"] + STEP_DB
    high = later[0]
    if high["failures"] == 0:
        # No slope to a zero rate, so we measure between the two
        middle = round((low["ebn0"] + high["ebn0"]) / 2, 4)
        if high["ebn0"] - low["ebn0"] < 0.02:
            raise StudyError(f"no failures at {high['ebn0']} dB and no room for a point "
                             "in between, run more sectors")
        return None, middle
    slope = (math.log10(high["fer"]) - math.log10(low["fer"])) / (high["ebn0"] - low["ebn0"])
    return low["ebn0"] + (math.log10(TARGET_FER) - math.log10(low["fer"])) / slope, None


def curve(runner, mode, grid, offset, qscale, sectors, extra):
    points = [runner.fer(mode, ebn0, sectors, offset, qscale) for ebn0 in grid]
    for added in range(extra + 1):
        ebn0, next_point = crossing(points)
        if ebn0 is not None:
            return points, ebn0
        if added == extra:
            break
        runner.log(f"{mode}: 1e-3 not bracketed yet, adding {next_point:.4f} dB")
        points.append(runner.fer(mode, next_point, sectors, offset, qscale))
    raise StudyError(f"{mode}: a failure rate of 1e-3 is not bracketed by {sorted(p['ebn0'] for p in points)}")


def rst_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)).rstrip(),
             rule]
    lines += ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
              for row in rows]
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sweep-ebn0", type=float, nargs="+", default=[4.25, 4.30],
                        help="Eb/N0 points of the offset sweep")
    parser.add_argument("--sweep-sectors", type=int, default=2000)
    parser.add_argument("--offsets", type=int, nargs="+", default=[0, 1, 2, 3, 4])
    parser.add_argument("--offset", type=int, help="skip the sweep and use this offset")
    parser.add_argument("--float-ebn0", type=float, nargs="+", default=[4.30, 4.35, 4.40],
                        help="starting grid of the float curve, extended until 1e-3 is bracketed")
    parser.add_argument("--fixed-ebn0", type=float, nargs="+", default=[4.30, 4.35, 4.40],
                        help="starting grid of the fixed curve, extended in the same way")
    parser.add_argument("--sectors", type=int, default=20000)
    parser.add_argument("--modes", nargs="+", choices=["float", "fixed"],
                        default=["float", "fixed"], help="curves to run")
    parser.add_argument("--extra-points", type=int, default=4)
    parser.add_argument("--qscale", type=float, default=2.0)
    parser.add_argument("--limit", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--threads", type=int, default=default_threads())
    parser.add_argument("--build-dir", default="build/study")
    args = parser.parse_args()

    out_dir = ROOT / args.build_dir / "fer"
    out_dir.mkdir(parents=True, exist_ok=True)
    log_file = open(out_dir / "fer.log", "a")

    def log(text):
        print(text, flush=True)
        log_file.write(text + "\n")
        log_file.flush()

    log(f"fer study: {args.threads} threads, qscale {args.qscale:g}, limit {args.limit}, "
        f"seed {args.seed}")
    runner = Runner(args, log)
    results = {"qscale": args.qscale, "limit": args.limit, "seed": args.seed,
               "sectors": args.sectors}
    report = []

    # Offset sweep
    if args.offset is None:
        log("offset sweep")
        sweep = []
        for offset in args.offsets:
            points = [runner.fer("fixed", ebn0, args.sweep_sectors, offset, args.qscale)
                      for ebn0 in args.sweep_ebn0]
            sweep.append({"offset": offset, "points": points,
                          "failures": sum(point["failures"] for point in points),
                          "iterations": sum(point["iterations"] for point in points)})
        best = min(sweep, key=lambda row: (row["failures"], row["iterations"], row["offset"]))
        offset = best["offset"]
        results["sweep"] = sweep
        header = ["offset"] + [f"FER at {ebn0:.2f} dB" for ebn0 in args.sweep_ebn0] + \
                 [f"iterations at {ebn0:.2f} dB" for ebn0 in args.sweep_ebn0]
        rows = [[row["offset"]] + [f"{point['fer']:.2e}" for point in row["points"]] +
                [f"{point['average_iterations']:.2f}" for point in row["points"]] for row in sweep]
        report += [f"Offset sweep, {args.sweep_sectors} sectors a point", "",
                   rst_table(header, rows), "", f"chosen offset {offset}", ""]
        log(report[-2])
    else:
        offset = args.offset
    results["offset"] = offset

    # Curves
    crossings = {}
    for mode in args.modes:
        log(f"{mode} curve, {args.sectors} sectors a point")
        grid = args.float_ebn0 if mode == "float" else args.fixed_ebn0
        points, ebn0 = curve(runner, mode, grid, offset, args.qscale, args.sectors,
                             args.extra_points)
        crossings[mode] = ebn0
        results[mode] = sorted(points, key=lambda point: point["ebn0"])
        log(f"{mode}: FER 1e-3 at {ebn0:.3f} dB")

    if len(crossings) != 2:
        log("one curve only, no gap")
        return 0
    gap = crossings["fixed"] - crossings["float"]
    results["crossing"] = crossings
    results["gap_db"] = gap
    grid = sorted({point["ebn0"] for mode in ("float", "fixed") for point in results[mode]})
    by_mode = {mode: {point["ebn0"]: point for point in results[mode]} for mode in ("float", "fixed")}
    header = ["Eb/N0 (dB)", "float failures", "float FER", "float iterations",
              "fixed failures", "fixed FER", "fixed iterations"]
    rows = []
    for ebn0 in grid:
        row = [f"{ebn0:.3f}"]
        for mode in ("float", "fixed"):
            point = by_mode[mode].get(ebn0)
            if point is None:
                row += ["", "", ""]
            else:
                row += [str(point["failures"]), f"{point['fer']:.2e}",
                        f"{point['average_iterations']:.2f}"]
        rows.append(row)
    report += [f"Curves, {args.sectors} sectors a point, offset {offset}, qscale {args.qscale:g}",
               "", rst_table(header, rows), "",
               f"float FER 1e-3 at {crossings['float']:.3f} dB",
               f"fixed FER 1e-3 at {crossings['fixed']:.3f} dB",
               f"gap {gap:.3f} dB, limit {GAP_LIMIT_DB} dB: "
               + ("met" if gap <= GAP_LIMIT_DB else "MISSED")]
    (out_dir / "results.json").write_text(json.dumps(results, indent=2) + "\n")
    (out_dir / "results.txt").write_text("\n".join(report) + "\n")
    log("\n".join(report))
    return 0 if gap <= GAP_LIMIT_DB else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except StudyError as error:
        print(f"fer study failed: {error}", file=sys.stderr)
        sys.exit(2)
