#!/usr/bin/env python3
"""C2V word-length study of the fixed-point check node against the float model."""

import argparse
import json
import sys
from pathlib import Path

from fer import ROOT, Runner, StudyError, default_threads, rst_table, run_driver

WIDTHS = (5, 6, 7)
LISTS = ("full", "truncated")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ebn0", type=float, default=4.35,
                        help="Eb/N0 of the float decoder that supplies the messages")
    parser.add_argument("--sectors", type=int, default=500)
    parser.add_argument("--offset", type=int, default=0,
                        help="fill offset, the default that the error-rate study chose")
    parser.add_argument("--qscale", type=float, default=2.0)
    parser.add_argument("--fer-ebn0", type=float, default=4.30,
                        help="Eb/N0 of the closed-loop width runs")
    parser.add_argument("--fer-sectors", type=int, default=2000)
    parser.add_argument("--limit", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--threads", type=int, default=default_threads())
    parser.add_argument("--build-dir", default="build/study")
    args = parser.parse_args()

    out_dir = ROOT / args.build_dir / "wordlength"
    out_dir.mkdir(parents=True, exist_ok=True)
    log_file = open(out_dir / "wordlength.log", "a")

    def log(text):
        print(text, flush=True)
        log_file.write(text + "\n")
        log_file.flush()

    runner = Runner(args, log)
    results = {"ebn0": args.ebn0, "sectors": args.sectors, "offset": args.offset,
               "qscale": args.qscale}

    # Open loop, float messages through the fixed check node
    log(f"check-node error, {args.sectors} float sectors at {args.ebn0:.3f} dB")
    arguments = ["wordlength", "--ebn0", f"{args.ebn0:.4f}", "--sectors", str(args.sectors),
                 "--offset", str(args.offset), "--qscale", f"{args.qscale:g}", "--nm", "6",
                 "--limit", str(args.limit), "--seed", str(args.seed),
                 "--threads", str(args.threads)]
    records, _ = run_driver(runner.driver, arguments, runner.cache_dir, log)
    summary = [record for record in records if record["record"] == "wordlength"]
    errors = {(record["w_m"], record["lists"]): record
              for record in records if record["record"] == "c2v"}
    if len(summary) != 1 or sorted(errors) != sorted((w, l) for w in WIDTHS for l in LISTS):
        raise StudyError(f"incomplete word-length output: {records}")
    summary = summary[0]
    if summary["float_mismatches"] != 0:
        raise StudyError(f"{summary['float_mismatches']} sectors differ from the float decoder")
    results["summary"] = summary
    results["c2v"] = [errors[(w, l)] for w in WIDTHS for l in LISTS]

    lsb = 1.0 / args.qscale
    total_rows = []
    range_rows = []
    for w_m in WIDTHS:
        for lists in LISTS:
            record = errors[(w_m, lists)]
            entries = record["entries"]
            in_range = max(record["entries"] - record["saturated"], 1)
            label = [str(w_m), lists]
            total_rows.append(label + [
                f"{((1 << w_m) - 1) * lsb:.1f}",
                f"{100.0 * record['saturated'] / entries:.2f}",
                f"{record['mae']:.3f}", f"{record['rmse']:.3f}", f"{record['mme']:.1f}"])
            range_rows.append(label + [
                f"{record['in_range_mae']:.3f}", f"{record['in_range_rmse']:.3f}",
                f"{record['in_range_mme']:.1f}",
                f"{100.0 * record['beyond_one'] / in_range:.2f}"])
    messages = errors[(6, "full")]["messages"]
    report = [
        f"{args.sectors} sectors at {args.ebn0:.3f} dB, {summary['decoded']} decoded, "
        f"{summary['iterations']} iterations, {messages} C2V messages of 15 entries, "
        f"offset {args.offset}, qscale {args.qscale:g}, errors in LSB of {lsb:g}",
        "",
        rst_table(["W_m", "lists", "range (LLR)", "saturated (%)", "MAE", "RMSE", "MME"],
                  total_rows),
        "",
        rst_table(["W_m", "lists", "in-range MAE", "RMSE", "MME", "beyond 1 LSB (%)"],
                  range_rows),
        ""]

    # Closed loop, message and APP widths
    log(f"closed-loop widths, {args.fer_sectors} sectors at {args.fer_ebn0:.3f} dB")
    loops = [("float", 6, None)] + [("fixed", w_m, w_m + 2) for w_m in WIDTHS] + \
            [("fixed", 6, 7), ("fixed", 6, 6)]
    loop_rows = []
    results["closed_loop"] = []
    for mode, w_m, app_width in loops:
        point = runner.fer(mode, args.fer_ebn0, args.fer_sectors, args.offset, args.qscale,
                           w_m=w_m, app_width=app_width)
        results["closed_loop"].append(point)
        loop_rows.append([mode, str(w_m) if mode == "fixed" else "",
                          str(app_width) if mode == "fixed" else "",
                          str(point["failures"]), f"{point['fer']:.2e}",
                          f"{point['average_iterations']:.2f}"])
    report += [f"Closed loop, {args.fer_sectors} sectors at {args.fer_ebn0:.3f} dB, "
               f"offset {args.offset}", "",
               rst_table(["model", "W_m", "W_app", "failures", "FER", "iterations"], loop_rows)]

    (out_dir / "results.json").write_text(json.dumps(results, indent=2) + "\n")
    (out_dir / "results.txt").write_text("\n".join(report) + "\n")
    log("\n".join(report))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except StudyError as error:
        print(f"word-length study failed: {error}", file=sys.stderr)
        sys.exit(2)
