#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf from a fixed seed and appends rows to the table.
run:  applies each selected row to a copy of rtl/ and runs its test there.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "cfg", "test", "seed", "plusargs"]

UNITS = ["in", "mem", "vnu", "cnu", "sched", "term", "out"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\s)\^(?=\s)", "|"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"!(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|start|stop|done|count|first|last|enable|release|"
    r"free|seq|iter|pointer|wait|stall|hold|limit|phase|pending|active|retry|rst_n")


def unit_of(name):
    match = re.match(r"brd_([a-z]+)", name)
    if match and match.group(1) in UNITS:
        return match.group(1)
    return None


def candidate_lines():
    """Lines of unit RTL that one operator of the list can change."""
    rows = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        unit = unit_of(name)
        if not name.endswith(".sv") or unit is None:
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(("import", "localparam", "parameter",
                                                    "typedef", "input", "output", "`")):
                continue
            if "assert" in code or "$" in code or stripped.startswith("for ") or "genvar" in code \
                    or re.search(r"begin\s*:\s*gen", code):
                continue
            mutated = mutate(code)
            if mutated is None:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((unit, kind, path, number, code.rstrip(), mutated.rstrip()))
    return rows


def mutate(code):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():]
    return None


def shuf(items, seed):
    """Order items with shuf from a fixed random source."""
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "--random-source=" + source], input=text,
                            capture_output=True, text=True, check=True)
    return [items[int(value)] for value in result.stdout.split()]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# One-line RTL faults, drawn by scripts/mutants.py draw. Rows are only added.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [line for line in candidate_lines() if (line[2], str(line[3])) not in taken]
    added = []
    for kind in ("control", "data"):
        want = args.count // 2 if kind == "control" else args.count - args.count // 2
        per_unit = {unit: [line for line in pool if line[0] == unit and line[1] == kind]
                    for unit in UNITS}
        order = {unit: shuf(lines, f"{args.seed}-{kind}-{unit}") for unit, lines in per_unit.items()}
        # round-robin over units so every unit gets its share
        while want > 0 and any(order.values()):
            for unit in UNITS:
                if want > 0 and order[unit]:
                    added.append(order[unit].pop(0))
                    want -= 1
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for unit, kind, path, number, old, new in added:
        rows.append({"id": next_id, "unit": unit, "kind": kind, "file": path, "line": number,
                     "old": old.strip(), "new": new.strip(), "cfg": args.cfg, "test": args.test,
                     "seed": args.test_seed, "plusargs": "+start_random"})
        next_id += 1
    write_table(rows)
    print(f"drew {len(added)} rows into {os.path.relpath(TABLE, ROOT)}")
    return 0


def apply(row, target):
    """Copy rtl/ into target and apply the row there, near its recorded line."""
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(target, "rtl"))
    path = os.path.join(target, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    recorded = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines)
               if text.split("//")[0].strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda candidate: abs(candidate - recorded))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    with open(os.path.join(ROOT, "rtl", "brd_units.f")) as handle:
        units = handle.read()
    with open(os.path.join(target, "brd_units.f"), "w") as handle:
        handle.write(re.sub(r"^rtl/", target + "/rtl/", units, flags=re.M))
    return True


def run_one(row, timeout):
    """Apply one row to a copy and run its test; the cycle watchdog counts, a time-out does not."""
    name = f"mutant {row['id']} ({row['unit']} {row['file']}:{row['line']})"
    target = os.path.join(ROOT, "build", "mutants", f"m{row['id']}")
    if not apply(row, target):
        return f"FAIL {name}: the line is gone"
    log = os.path.join(target, "run.log")
    started = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(
                ["make", "--no-print-directory", "sim", f"CFG={row['cfg']}",
                 f"TEST={row['test']}", f"SEED={row['seed']}", f"PLUSARGS={row.get('plusargs') or '+start_random'}",
                 f"UNITS_LIST={target}/brd_units.f", f"BUILD_DIR={target}/build"],
                cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return f"FAIL {name}: wall-clock time-out, which is no kill"
    with open(log) as handle:
        text = handle.read()
    seconds = time.time() - started
    if re.search(r"^testbench build failed", text, re.M):
        return f"FAIL {name}: does not build"
    if "time-out after" in text:
        return f"FAIL {name}: wall-clock time-out, which is no kill"
    if result.returncode != 0:
        return f"PASS {name}: killed by {row['cfg']} {row['test']} {row['seed']} in {seconds:.0f} s"
    return f"FAIL {name}: survived {row['cfg']} {row['test']} {row['seed']}"


def run(args):
    rows = read_table()
    units = set(args.units.split(",")) if args.units else set(UNITS)
    selected = [row for row in rows if row["unit"] in units]
    if args.ids:
        wanted = set(args.ids.split(","))
        selected = [row for row in selected if row["id"] in wanted]
    if not selected:
        print("no mutants selected")
        return 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.timeout), selected))
    for line in results:
        print(line)
    killed = sum(1 for line in results if line.startswith("PASS"))
    survived = len(results) - killed
    print(f"{killed} killed, {survived} survived")
    return 0 if survived == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="brd")
    draw_parser.add_argument("--cfg", default="z32_p8")
    draw_parser.add_argument("--test", default="mixed")
    draw_parser.add_argument("--test-seed", default="1")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
