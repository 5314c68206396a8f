#!/usr/bin/env python3
"""Word lengths of the fixed-point equalizer against its float model, and steps of its timing loop."""

import argparse
import json
import subprocess
import sys
import time

from eq_fer import REGISTERS, ROOT, Runner, StudyError, rst_table, study_log
from fer import default_threads

OUT_WIDTHS = (6, 7, 8)
COEF_WIDTHS = (10, 8)
SETTLE_SHARE = 0.1

# Gain pairs of the step runs: the default and one step either side of it
STEP_GAINS = (("0B070A08", "default, KP_TRK 7, KI_TRK 11"),
              ("0B060A08", "KP_TRK 6"),
              ("0B080A08", "KP_TRK 8"),
              ("0C070A08", "KI_TRK 12"))
STEPS = (("phase", 0.25, 0.0), ("rate", 0.0, 0.1))


def scaled_gain(out_w):
    """LOOP_GAIN with the same loop gain at another OUT_W.

    A timing error is a sum of products of two samples, so one bit less of OUT_W divides it
    by four, and every gain field moves two steps to make up for it.
    """
    word = int(REGISTERS["loop_gain"], 16)
    shift = 2 * (8 - out_w)
    fields = [((word >> position) & 0x1F) - shift for position in (0, 8, 16, 24)]
    if min(fields) < 0:
        raise StudyError(f"no LOOP_GAIN for OUT_W {out_w}")
    return "".join(f"{field:02X}" for field in reversed(fields))


def registers(out_w=8):
    return ["--loop-gain", scaled_gain(out_w), "--zps", REGISTERS["zps"], "--mode",
            REGISTERS["mode"], "--preamble", str(REGISTERS["preamble"])]


def step_run(driver, loop_gain, phase, rate, snr):
    arguments = ["--task", "step", "--snr", f"{snr:.4f}", "--step-phase", f"{phase}",
                 "--step-rate", f"{rate}"] + registers()
    arguments[arguments.index("--loop-gain") + 1] = loop_gain
    result = subprocess.run(["nice", str(driver)] + arguments, cwd=ROOT, capture_output=True,
                            text=True)
    if result.returncode != 0:
        raise StudyError(f"step run failed: {' '.join(arguments)}\n{result.stderr}")
    lines = result.stdout.splitlines()
    if not lines or not lines[0].startswith("step "):
        raise StudyError(f"unparsed step output: {lines[:1]}")
    trace = []
    for line in lines[1:]:
        words = line.split()
        if len(words) != 5 or words[0] != "trace":
            raise StudyError(f"unparsed trace line: {line!r}")
        trace.append((int(words[1]), float(words[2]), float(words[3]), float(words[4])))
    if not trace or trace[-1][0] < 1024:
        raise StudyError(f"step trace too short: {' '.join(arguments)}")
    return trace


def step_figures(trace, phase, rate, loop_gain):
    """Peak, overshoot, settling beat and the residual of one step response.

    Also the share of beats whose integral step, (u 2^8) >> KI_TRK in units of 2^-I_FRAC,
    stays below one LSB of T, which an integrator no wider than T would lose.
    """
    ki_trk = (int(loop_gain, 16) >> 24) & 0x1F
    small = sum(1 for entry in trace if abs(entry[3]) < 2 ** ki_trk) / len(trace)
    after = [entry for entry in trace if entry[0] >= 0]
    errors = [entry[1] for entry in after]
    size = phase if phase else max(abs(error) for error in errors)
    band = SETTLE_SHARE * size
    settle = 0
    for beat, error, _, _ in after:
        if abs(error) > band:
            settle = beat + 1
    tail = [error for beat, error, _, _ in after if beat >= after[-1][0] - 511]
    residual = (sum(error * error for error in tail) / len(tail)) ** 0.5
    if phase:
        overshoot = max(0.0, -min(errors)) / phase
    else:
        overshoot = float("nan")
    final_t = after[-1][2]
    wanted_t = 1.0 + rate / 100.0
    return {"peak": max(abs(error) for error in errors), "overshoot": overshoot,
            "settle": settle if settle <= after[-1][0] else None, "residual": residual,
            "final_t_error": final_t - wanted_t, "last_beat": after[-1][0],
            "small_steps": small}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, default=16.0,
                        help="SNR of the word-length runs, the chain's FER 1e-3 point")
    parser.add_argument("--reads", type=int, default=100, help="reads a word-length run")
    parser.add_argument("--step-snr", type=float, default=40.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--threads", type=int, default=min(6, default_threads()))
    parser.add_argument("--build-dir", default="build/study")
    args = parser.parse_args()

    out_dir, log = study_log(args.build_dir, "eq_wordlength")
    start = time.monotonic()
    log(f"equalizer word lengths: {args.reads} reads a run at {args.snr} dB, "
        f"{args.threads} threads, seed {args.seed}")
    runner = Runner(args.build_dir, args.threads, args.seed, log)

    # Output samples against the float model
    rows = []
    results = {"reads": args.reads, "snr": args.snr, "seed": args.seed, "widths": [],
               "steps": []}
    for coef_w in COEF_WIDTHS:
        for out_w in OUT_WIDTHS:
            record = runner.run("wordlength", ["--task", "wordlength", "--snr", f"{args.snr:.4f}", "--sectors",
                                               str(args.reads), "--out-w", str(out_w),
                                               "--coef-w", str(coef_w)] + registers(out_w))
            if record["samples"] == 0:
                raise StudyError(f"OUT_W {out_w}, COEF_W {coef_w}: no sample compared")
            results["widths"].append(record)
            rows.append([str(out_w), str(coef_w), f"0x{scaled_gain(out_w)}", str(record["found"]),
                         str(record["mark_differs"]),
                         str(record["samples"]), f"{record['mean_abs']:.3f}",
                         f"{record['rms']:.3f}", f"{record['max']:.2f}"])
    width_table = rst_table(["OUT_W", "COEF_W", "LOOP_GAIN", "locked", "other mark", "samples",
                             "MAE (LSB8)", "RMSE (LSB8)", "MME (LSB8)"], rows)

    # Steps of the timing loop
    rows = []
    for loop_gain, name in STEP_GAINS:
        for kind, phase, rate in STEPS:
            trace = step_run(runner.driver, loop_gain, phase, rate, args.step_snr)
            figures = step_figures(trace, phase, rate, loop_gain)
            figures.update({"loop_gain": loop_gain, "kind": kind})
            results["steps"].append(figures)
            (out_dir / f"step_{kind}_{loop_gain}.txt").write_text(
                "\n".join(" ".join(str(value) for value in entry) for entry in trace) + "\n")
            rows.append([f"0x{loop_gain}", name, kind, f"{figures['peak']:.3f}",
                         "-" if kind == "rate" else f"{figures['overshoot']:.2f}",
                         "not settled" if figures["settle"] is None else str(figures["settle"]),
                         f"{figures['residual']:.4f}", f"{figures['final_t_error']:.2e}",
                         f"{100 * figures['small_steps']:.0f}%"])
    step_table = rst_table(["LOOP_GAIN", "gains", "step", "peak (bit)", "overshoot",
                            "settled after (beats)", "RMS, last 512 beats (bit)",
                            "final T error", "steps below T LSB"], rows)

    elapsed = time.monotonic() - start
    results["run_seconds"] = elapsed
    report = [f"{args.reads} reads a width run at {args.snr} dB, seed {args.seed}", "",
              width_table, "",
              f"steps at {args.step_snr} dB: a phase step of 0.25 bit and a rate step of 0.1%, "
              f"{int(SETTLE_SHARE * 100)}% band", "", step_table, "",
              f"run time {elapsed:.0f} s on {args.threads} threads"]
    (out_dir / "results.json").write_text(json.dumps(results, indent=2) + "\n")
    (out_dir / "results.txt").write_text("\n".join(report) + "\n")
    log("\n".join(report))
    default = [entry for entry in results["steps"] if entry["loop_gain"] == STEP_GAINS[0][0]]
    return 0 if all(entry["settle"] is not None for entry in default) else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except StudyError as error:
        print(f"equalizer word-length study failed: {error}", file=sys.stderr)
        sys.exit(2)
