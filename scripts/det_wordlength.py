#!/usr/bin/env python3
"""Word-length study of the fixed-point detector against the float detector."""

import argparse
import json
import math
import sys
import time

from det_fer import ROOT, Runner, StudyError, nproc, rst_table

DEFAULT = {"sample_w": 8, "bm_shift": 12, "bm_max": 255, "pm_w": 12, "a": 32}
NAMES = {"sample_w": "SAMPLE_W", "bm_shift": "BM_SHIFT", "bm_max": "BM_MAX", "pm_w": "PM_W",
         "a": "A"}


def least_pm_w(bm_max):
    """Smallest PM_W whose half range exceeds two candidates' spread of 5 BM_MAX."""
    pm_w = 2
    while (1 << (pm_w - 1)) <= 5 * bm_max:
        pm_w += 1
    return pm_w


def variants():
    """Each word length alone from the default, BM_MAX with the PM_W its bound needs."""
    rows = [("default", dict(DEFAULT))]
    for value in (6, 7):
        rows.append((f"SAMPLE_W {value}", dict(DEFAULT, sample_w=value)))
    for value in (10, 11, 13):
        rows.append((f"BM_SHIFT {value}", dict(DEFAULT, bm_shift=value)))
    for value in (127, 511):
        rows.append((f"BM_MAX {value}, PM_W {least_pm_w(value)}",
                     dict(DEFAULT, bm_max=value, pm_w=least_pm_w(value))))
    rows.append(("BM_MAX 511, PM_W 12", dict(DEFAULT, bm_max=511)))
    for value in (10, 11, 13):
        rows.append((f"PM_W {value}", dict(DEFAULT, pm_w=value)))
    for value in (8, 16, 24, 48):
        rows.append((f"A {value}", dict(DEFAULT, a=value)))
    return rows


def equivalent_snr(reference, rate, key):
    """Float SNR giving the same rate, by log-linear interpolation on the float curve."""
    points = sorted(reference, key=lambda point: point["snr"])
    for low, high in zip(points, points[1:]):
        if low[key] >= rate >= high[key] and low[key] > high[key]:
            slope = (math.log10(high[key]) - math.log10(low[key])) / (high["snr"] - low["snr"])
            return low["snr"] + (math.log10(rate) - math.log10(low[key])) / slope
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, default=9.8,
                        help="SNR of the word-length runs, near the FER 1e-3 point")
    parser.add_argument("--sectors", type=int, default=400, help="detector sectors a run")
    parser.add_argument("--float-offsets", type=float, nargs="+",
                        default=[-0.3, -0.2, -0.1, 0.0, 0.1, 0.2],
                        help="SNR offsets of the float reference curve")
    parser.add_argument("--fer-snr", type=float, default=9.6,
                        help="SNR of the runs through the decoder")
    parser.add_argument("--fer-sectors", type=int, default=2000,
                        help="sectors through the decoder a choice, 0 for none")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--threads", type=int, default=nproc())
    parser.add_argument("--build-dir", default="build/study")
    args = parser.parse_args()

    out_dir = ROOT / args.build_dir / "det_wordlength"
    out_dir.mkdir(parents=True, exist_ok=True)
    log_file = open(out_dir / "det_wordlength.log", "a")

    def log(text):
        print(text, flush=True)
        log_file.write(text + "\n")
        log_file.flush()

    start = time.monotonic()
    runner = Runner(args.build_dir, args.threads, args.seed, log)
    results = {"snr": args.snr, "sectors": args.sectors, "seed": args.seed}

    # Float reference curve
    log(f"float reference, {args.sectors} sectors a point")
    reference = [runner.run("float", round(args.snr + offset, 4), args.sectors, decode=False)
                 for offset in args.float_offsets]
    results["float"] = reference
    nominal = [point for point in reference if abs(point["snr"] - args.snr) < 1e-6]
    if not nominal:
        raise StudyError("the float offsets must include 0")
    nominal = nominal[0]

    # Fixed-point choices at the nominal SNR
    log(f"fixed-point choices at {args.snr:.2f} dB")
    rows = []
    results["choices"] = []
    for label, config in variants():
        point = runner.run("fixed", args.snr, args.sectors, decode=False, **config)
        losses = {}
        for key in ("ser", "ber"):
            snr = equivalent_snr(reference, point[key], key)
            losses[key] = None if snr is None else args.snr - snr
        point.update({"label": label, "loss_ser_db": losses["ser"], "loss_ber_db": losses["ber"]})
        results["choices"].append(point)
        rows.append([label, f"{point['ber']:.4e}", f"{point['ser']:.4e}",
                     f"{point['ser'] / nominal['ser']:.4f}",
                     "off curve" if losses["ser"] is None else f"{losses['ser']:+.3f}",
                     "off curve" if losses["ber"] is None else f"{losses['ber']:+.3f}"])
    rows.insert(0, ["float detector", f"{nominal['ber']:.4e}", f"{nominal['ser']:.4e}",
                    "1.0000", "0", "0"])

    reference_rows = [[f"{point['snr']:.2f}", f"{point['ber']:.4e}", f"{point['ser']:.4e}"]
                      for point in reference]
    bound_rows = [[str(bm_max), str(5 * bm_max), str(least_pm_w(bm_max)),
                   str(1 << (least_pm_w(bm_max) - 1))] for bm_max in (127, 255, 511)]
    report = [f"Float reference, {args.sectors} sectors a point, seed {args.seed}", "",
              rst_table(["SNR (dB)", "BER", "SER"], reference_rows), "",
              "Bound of the modulo compare", "",
              rst_table(["BM_MAX", "5 BM_MAX", "least PM_W", "2^(PM_W - 1)"], bound_rows), "",
              f"Choices at {args.snr:.2f} dB, {args.sectors} sectors each", "",
              rst_table(["choice", "BER", "SER", "SER / float", "loss by SER (dB)",
                         "loss by BER (dB)"], rows), ""]

    # Through the decoder
    if args.fer_sectors > 0:
        log(f"through the decoder, {args.fer_sectors} sectors at {args.fer_snr:.2f} dB")
        fer_rows = []
        results["fer"] = []
        chains = [("float detector", "float", DEFAULT)] + \
                 [(label, "fixed", config) for label, config in variants()]
        for label, chain, config in chains:
            point = runner.run(chain, args.fer_snr, args.fer_sectors, **config)
            point["label"] = label
            results["fer"].append(point)
            fer_rows.append([label, str(point["failures"]), f"{point['fer']:.2e}",
                             f"{point['average_iterations']:.3f}"])
        report += [f"Through the decoder, {args.fer_sectors} sectors at {args.fer_snr:.2f} dB", "",
                   rst_table(["choice", "failures", "FER", "iterations"], fer_rows), ""]

    elapsed = time.monotonic() - start
    results["run_seconds"] = elapsed
    report.append(f"run time {elapsed:.0f} s on {args.threads} threads "
                  f"({runner.seconds:.0f} s in new driver runs)")
    (out_dir / "results.json").write_text(json.dumps(results, indent=2) + "\n")
    (out_dir / "results.txt").write_text("\n".join(report) + "\n")
    log("\n".join(report))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except StudyError as error:
        print(f"detector word-length study failed: {error}", file=sys.stderr)
        sys.exit(2)
