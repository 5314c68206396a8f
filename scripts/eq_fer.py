#!/usr/bin/env python3
"""Sector failure rate of the equalizer chained into the detector and decoder models."""

import argparse
import json
import math
import subprocess
import sys
import time

from fer import ROOT, StudyError, default_threads, rst_table, run_driver

TARGET_FER = 1e-3
GAP_LIMIT_DB = 0.2
STEP_DB = 0.1
FULL_READS = 20000
CHAINS = ("fixed", "float", "ideal")
CHAIN_NAMES = {
    "fixed": "fixed-point equalizer",
    "float": "floating-point equalizer",
    "ideal": "ideal front end",
}

# Registers and format of the runs, the defaults proposed with the lock study
REGISTERS = {"loop_gain": "0B070A08", "zps": "00000610", "mode": "00400048", "preamble": 2048}


def build_driver(build_dir, build=True):
    if build:
        command = ["make", "--no-print-directory", "-s", "-f", "dv/model/study.mk",
                   "study-eq-driver", f"STUDY_BUILD_DIR={build_dir}"]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            raise StudyError("driver build failed:\n" + result.stdout + result.stderr)
    driver = ROOT / build_dir / "brd_eq_study"
    if not driver.is_file():
        raise StudyError(f"driver {driver} was not built")
    return driver


def study_log(build_dir, name):
    """Output folder of a study and a log that prints and appends to its file."""
    out_dir = ROOT / build_dir / name
    out_dir.mkdir(parents=True, exist_ok=True)
    path = out_dir / f"{name}.log"

    def log(text):
        print(text, flush=True)
        with open(path, "a") as log_file:
            log_file.write(text + "\n")

    return out_dir, log


class Runner:
    """The study driver with the shared result cache."""

    def __init__(self, build_dir, threads, seed, log, build=True):
        self.threads = threads
        self.seed = seed
        self.log = log
        self.cache_dir = ROOT / build_dir / "cache"
        self.driver = build_driver(build_dir, build)
        self.seconds = 0.0

    def run(self, record, arguments):
        arguments = arguments + ["--seed", str(self.seed), "--threads", str(self.threads)]
        records, seconds = run_driver(self.driver, arguments, self.cache_dir, self.log)
        self.seconds += seconds or 0.0
        if len(records) != 1 or records[0]["record"] != record:
            raise StudyError(f"expected one {record} line, got {records}")
        return records[0]


def point(runner, chain, pw50, snr, reads):
    arguments = ["--chain", chain, "--pw50", f"{pw50:.2f}", "--snr", f"{snr:.4f}",
                 "--sectors", str(reads), "--loop-gain", REGISTERS["loop_gain"],
                 "--zps", REGISTERS["zps"], "--mode", REGISTERS["mode"],
                 "--preamble", str(REGISTERS["preamble"])]
    record = runner.run("fer", ["--task", "fer"] + arguments)
    if record["sectors"] != reads:
        raise StudyError(f"driver ran {record['sectors']} reads, asked for {reads}")
    record["fer"] = record["failures"] / reads
    bits = record["locked_bits"]
    record["fdts_ber"] = record["fdts_errors"] / bits if bits else float("nan")
    record["viterbi_ber"] = record["viterbi_errors"] / bits if bits else float("nan")
    record["det_ber"] = record["det_bit_errors"] / bits if bits else float("nan")
    runner.log(f"  {chain} {snr:.2f} dB: {record['failures']} failures, {record['missed']} "
               f"misses, {record['wrong_bit']} wrong bit, {record['slips']} slips")
    return record


def crossing(points):
    """SNR where log10(FER) crosses the target, or None and the SNR of the next point."""
    points = sorted(points, key=lambda entry: entry["snr"])
    above = [entry for entry in points if entry["fer"] >= TARGET_FER]
    below = [entry for entry in points if entry["fer"] < TARGET_FER]
    if not above:
        return None, round(points[0]["snr"] - STEP_DB, 4)
    if not below:
        return None, round(points[-1]["snr"] + STEP_DB, 4)
    low = max(above, key=lambda entry: entry["snr"])
    high = [entry for entry in points if entry["snr"] > low["snr"]][0]
    if high["failures"] == 0 and 1.0 / high["sectors"] >= TARGET_FER:
        # Too few reads to see 1e-3, so only the two points that bracket it are known
        return (low["snr"], high["snr"]), None
    if high["failures"] == 0:
        # A zero count gives no slope, so we use the rate of one failure, which places the
        # crossing no lower than the true one
        high_fer = 1.0 / high["sectors"]
    else:
        high_fer = high["fer"]
    if high_fer >= TARGET_FER:
        return None, round((low["snr"] + high["snr"]) / 2, 4)
    slope = (math.log10(high_fer) - math.log10(low["fer"])) / (high["snr"] - low["snr"])
    return low["snr"] + (math.log10(TARGET_FER) - math.log10(low["fer"])) / slope, None


def curve(runner, chain, pw50, grid, reads, extra):
    points = [point(runner, chain, pw50, snr, reads) for snr in grid]
    for added in range(extra + 1):
        snr, next_snr = crossing(points)
        if snr is not None:
            return sorted(points, key=lambda entry: entry["snr"]), snr
        if added == extra:
            break
        runner.log(f"{chain}: 1e-3 not bracketed, adding {next_snr:.2f} dB")
        points.append(point(runner, chain, pw50, next_snr, reads))
    return sorted(points, key=lambda entry: entry["snr"]), None


def describe(snr):
    if snr is None:
        return "not bracketed"
    if isinstance(snr, tuple):
        return f"{snr[0]:.2f} to {snr[1]:.2f} dB"
    return f"{snr:.3f} dB"


def table(results, pw50_key):
    header = ["chain", "SNR (dB)", "failures", "FER", "misses", "wrong bit", "slips",
              "FDTS/DF BER", "Viterbi BER", "detector BER", "iterations"]
    rows = []
    for chain in CHAINS:
        for entry in results[pw50_key].get(chain, {}).get("points", []):
            rows.append([chain, f"{entry['snr']:.2f}", str(entry["failures"]), f"{entry['fer']:.2e}",
                         str(entry["missed"]), str(entry["wrong_bit"]), str(entry["slips"]),
                         f"{entry['fdts_ber']:.3e}", f"{entry['viterbi_ber']:.3e}",
                         f"{entry['det_ber']:.3e}",
                         f"{entry['iterations'] / entry['sectors']:.2f}"])
    return rst_table(header, rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reads", type=int, default=FULL_READS, help="reads a point")
    parser.add_argument("--fixed-snr", type=float, nargs="+", default=[16.0, 16.1],
                        help="starting grid of the fixed chain, extended until 1e-3 is bracketed")
    parser.add_argument("--float-snr", type=float, nargs="+", default=[16.0, 16.1])
    parser.add_argument("--ideal-snr", type=float, nargs="+", default=[15.6, 15.7])
    parser.add_argument("--wide-snr", type=float, nargs="+", default=[17.7, 17.8],
                        help="starting grid of the equalizers at PW50 = 2.4")
    parser.add_argument("--wide-ideal-snr", type=float, nargs="+", default=[17.5, 17.6])
    parser.add_argument("--chains", nargs="*", default=list(CHAINS), help="chains at PW50 = 2.0")
    parser.add_argument("--wide-chains", nargs="*", default=list(CHAINS))
    parser.add_argument("--wide-reads", type=int, help="reads a point at PW50 = 2.4 (--reads)")
    parser.add_argument("--extra-points", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--threads", type=int, default=min(4, default_threads()))
    parser.add_argument("--build-dir", default="build/study")
    parser.add_argument("--no-build", action="store_true",
                        help="take the driver already built in the build folder, so that a resumed "
                             "run keeps its cached points after a change to the model sources")
    args = parser.parse_args()

    out_dir, log = study_log(args.build_dir, "eq_fer")
    start = time.monotonic()
    log(f"equalizer error rate: {args.reads} reads a point, {args.threads} threads, "
        f"seed {args.seed}, registers {REGISTERS}")
    runner = Runner(args.build_dir, args.threads, args.seed, log, not args.no_build)
    grids = {"fixed": args.fixed_snr, "float": args.float_snr, "ideal": args.ideal_snr}
    wide_reads = args.wide_reads or args.reads
    results = {"reads": args.reads, "wide_reads": wide_reads, "seed": args.seed,
               "registers": REGISTERS, "pw50_2.0": {}, "pw50_2.4": {}}
    for pw50, key, chains, reads in ((2.0, "pw50_2.0", args.chains, args.reads),
                                     (2.4, "pw50_2.4", args.wide_chains, wide_reads)):
        for chain in chains:
            if pw50 == 2.0:
                grid = grids[chain]
            else:
                grid = args.wide_ideal_snr if chain == "ideal" else args.wide_snr
            log(f"{chain} chain, PW50 {pw50}, {reads} reads a point")
            points, snr = curve(runner, chain, pw50, grid, reads, args.extra_points)
            results[key][chain] = {"points": points, "crossing": snr}
            log(f"{chain}: FER 1e-3 at {describe(snr)}")

    report = [f"{args.reads} reads a point at PW50/T = 2.0 and {wide_reads} at 2.4, "
              f"seed {args.seed}", ""]
    verdict = 0
    for key, title in (("pw50_2.0", "PW50/T = 2.0"), ("pw50_2.4", "PW50/T = 2.4")):
        chains = results[key]
        crossings = {chain: chains[chain]["crossing"] for chain in chains}
        report += [title, "", table(results, key), ""]
        report.append(rst_table(["chain", "SNR at FER 1e-3"],
                                [[CHAIN_NAMES[chain], describe(snr)] for chain, snr in crossings.items()]))
        report.append("")
        if not all(isinstance(crossings.get(chain), float) for chain in ("fixed", "float")):
            report.append("gap fixed - float: not measured, a crossing is not interpolated")
            verdict = 1 if key == "pw50_2.0" else verdict
            continue
        gap = crossings["fixed"] - crossings["float"]
        results[key]["gap_db"] = gap
        line = f"gap fixed - float {gap:.3f} dB"
        if key == "pw50_2.0":
            line += f", limit {GAP_LIMIT_DB} dB: " + ("met" if gap <= GAP_LIMIT_DB else "MISSED")
            if gap > GAP_LIMIT_DB:
                verdict = 1
            misses = sum(entry["missed"] for entry in chains["fixed"]["points"]
                         if entry["snr"] >= crossings["fixed"])
            report.append(f"sync misses of the fixed chain at and above its 1e-3 point: {misses}")
            if misses:
                verdict = 1
        report.append(line)
        if isinstance(crossings.get("ideal"), float):
            report.append(f"loss to the ideal front end: fixed {crossings['fixed'] - crossings['ideal']:.3f} dB, "
                          f"float {crossings['float'] - crossings['ideal']:.3f} dB")
        report.append("")
    elapsed = time.monotonic() - start
    report.append(f"run time {elapsed:.0f} s on {args.threads} threads "
                  f"({runner.seconds:.0f} s in new driver runs)")
    if min(args.reads, wide_reads) < FULL_READS:
        report.append(f"short run: {args.reads} and {wide_reads} reads a point, against {FULL_READS}")
        verdict = verdict or 1
    results["run_seconds"] = elapsed
    (out_dir / "results.json").write_text(json.dumps(results, indent=2) + "\n")
    (out_dir / "results.txt").write_text("\n".join(report) + "\n")
    log("\n".join(report))
    return verdict


if __name__ == "__main__":
    try:
        sys.exit(main())
    except StudyError as error:
        print(f"equalizer error-rate study failed: {error}", file=sys.stderr)
        sys.exit(2)
