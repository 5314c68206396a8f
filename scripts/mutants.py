#!/usr/bin/env python3
"""Draw and run one-line RTL mutants of the decoder or, with --design det or eq, a companion block.

draw: picks lines with shuf from a fixed seed and appends rows to the table.
run:  applies each selected row to a copy of rtl/ and runs its test there.
counts: the verdicts of every row of the three tables, from the item logs of make test or make ci.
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

# Detector
DET_TABLE = os.path.join(ROOT, "dv", "mutants", "det_mutants.tsv")
DET_FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "bench", "list", "seed", "plusargs", "note"]
DET_UNITS = ["in", "bmu", "acs", "engine", "out", "regs"]
DET_ENGINE_PARTS = ["slots", "fwd", "bwd", "soft"]
DET_CONTROL_WORDS = re.compile(
    CONTROL_WORDS.pattern + r"|accept|open|close|commit|copy|issue|reserved|flight|fill|push|pop|take|"
    r"abandon|wr_en|rd_en|written|step|window_end|final_beat|next_window|error|refused|legal|mapped|writable")
DET_DEFAULT_TEST = ("brd_det_top_tb", "dv/det/cfg/default.f", "1", "+test=random +start_random")
DET_SDC = "syn/brd_det_top.sdc"

# Equalizer, with rows in the detector's format
EQ_TABLE = os.path.join(ROOT, "dv", "mutants", "eq_mutants.tsv")
EQ_UNITS = ["in", "nco", "interp", "fir", "lms", "ted", "zps", "sync", "out", "regs"]
EQ_CONTROL_WORDS = re.compile(
    DET_CONTROL_WORDS.pattern + r"|found|miss|mark|credit|token|slot|window|mode|drain|load|queue|resolved|"
    r"gap|sync|zps|acq|room|flight")
EQ_DEFAULT_TEST = ("brd_eq_top_tb", "dv/eq/cfg/default.f", "1", "+test=random +start_random")
EQ_SDC = "syn/brd_eq_top.sdc"


def unit_of(name):
    match = re.match(r"brd_([a-z]+)", name)
    if match and match.group(1) in UNITS:
        return match.group(1)
    return None


def det_unit_of(name):
    match = re.match(r"brd_det_([a-z]+)\.sv$", name)
    if not match:
        return None
    if match.group(1) in DET_ENGINE_PARTS:
        return "engine"
    return match.group(1) if match.group(1) in DET_UNITS else None


def eq_unit_of(name):
    match = re.match(r"brd_eq_([a-z]+)(_[a-z]+)?\.sv$", name)
    if not match:
        return None
    return match.group(1) if match.group(1) in EQ_UNITS else None


def unit_files(design):
    if design == "det":
        folder = os.path.join("rtl", "det")
        unit_for = det_unit_of
    elif design == "eq":
        folder = os.path.join("rtl", "eq")
        unit_for = eq_unit_of
    else:
        folder = "rtl"
        unit_for = unit_of
    for name in sorted(os.listdir(os.path.join(ROOT, folder))):
        unit = unit_for(name)
        if name.endswith(".sv") and unit is not None:
            yield unit, os.path.join(folder, name)


def candidate_lines(design="decoder"):
    """Lines of unit RTL that one operator of the list can change."""
    control_words = {"det": DET_CONTROL_WORDS, "eq": EQ_CONTROL_WORDS}.get(design, CONTROL_WORDS)
    rows = []
    for unit, path in unit_files(design):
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
            kind = "control" if control_words.search(code) else "data"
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
    source = os.path.join(ROOT, build_dir(), "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "--random-source=" + source], input=text,
                            capture_output=True, text=True, check=True)
    return [items[int(value)] for value in result.stdout.split()]


def build_dir():
    return os.environ.get("BUILD_DIR") or "build"


# A --table option replaces the table of the chosen design, for trying rows on a copy
TABLE_OVERRIDE = {}


def table_of(design):
    return TABLE_OVERRIDE.get(design) or {"det": DET_TABLE, "eq": EQ_TABLE}.get(design, TABLE)


def read_table(design="decoder"):
    table = table_of(design)
    if not os.path.exists(table):
        return []
    with open(table) as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]


def write_table(rows, design="decoder"):
    table = table_of(design)
    fields = FIELDS if design == "decoder" else DET_FIELDS
    os.makedirs(os.path.dirname(table), exist_ok=True)
    # A table keeps the comment lines it has
    comments = []
    if os.path.exists(table):
        with open(table) as handle:
            comments = [line for line in handle if line.startswith("#")]
    with open(table, "w") as handle:
        if comments:
            handle.writelines(comments)
        elif design == "det":
            handle.write("# One-line RTL faults of the detector, drawn by scripts/mutants.py draw --design det."
                         " Rows are only added.\n")
        elif design == "eq":
            handle.write("# One-line RTL faults of the equalizer, drawn by scripts/mutants.py draw --design eq."
                         " Rows are only added.\n")
        else:
            handle.write("# One-line RTL faults, drawn by scripts/mutants.py draw. Rows are only added.\n")
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    units = {"det": DET_UNITS, "eq": EQ_UNITS}.get(args.design, UNITS)
    rows = read_table(args.design)
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [line for line in candidate_lines(args.design) if (line[2], str(line[3])) not in taken]
    added = []
    for kind in ("control", "data"):
        want = args.count // 2 if kind == "control" else args.count - args.count // 2
        per_unit = {unit: [line for line in pool if line[0] == unit and line[1] == kind]
                    for unit in units}
        order = {unit: shuf(lines, f"{args.seed}-{kind}-{unit}") for unit, lines in per_unit.items()}
        if args.design in ("det", "eq"):
            # The units differ much in size, so each unit gets one line of the
            # kind while lines last and the rest follow the line count.
            for unit in units:
                if want > 0 and order[unit]:
                    added.append(order[unit].pop(0))
                    want -= 1
            rest = [line for unit in units for line in order[unit]]
            added.extend(shuf(rest, f"{args.seed}-{kind}")[:max(want, 0)])
            continue
        # round-robin over units so every unit gets its share
        while want > 0 and any(order.values()):
            for unit in units:
                if want > 0 and order[unit]:
                    added.append(order[unit].pop(0))
                    want -= 1
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for unit, kind, path, number, old, new in added:
        row = {"id": next_id, "unit": unit, "kind": kind, "file": path, "line": number,
               "old": old.strip(), "new": new.strip()}
        if args.design in ("det", "eq"):
            bench, flist, seed, plusargs = DET_DEFAULT_TEST if args.design == "det" else EQ_DEFAULT_TEST
            row.update({"bench": args.bench or bench, "list": args.list or flist,
                        "seed": args.test_seed or seed, "plusargs": args.plusargs or plusargs})
        else:
            row.update({"cfg": args.cfg, "test": args.test, "seed": args.test_seed or "1",
                        "plusargs": "+start_random"})
        rows.append(row)
        next_id += 1
    write_table(rows, args.design)
    table = table_of(args.design)
    print(f"drew {len(added)} rows into {os.path.relpath(table, ROOT)}")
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


def redirect_list(path, target, flat):
    """Inline a file list and its -f includes, pointing every rtl/ path at the copy."""
    with open(os.path.join(ROOT, path)) as handle:
        for text in handle:
            line = text.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                redirect_list(line[3:].strip(), target, flat)
                continue
            flat.append(re.sub(r"^(\+incdir\+)?rtl/", lambda match: (match.group(1) or "") + target + "/rtl/",
                               line))


def rtl_folder():
    return os.path.join(ROOT, "rtl")


def apply_det(row, target):
    """Copy rtl/ into target and apply a detector row there, near its recorded line."""
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(rtl_folder(), os.path.join(target, "rtl"))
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
    if row["list"].endswith(".f"):
        flat = []
        redirect_list(row["list"], target, flat)
        with open(os.path.join(target, os.path.basename(row["list"])), "w") as handle:
            handle.write("\n".join(flat) + "\n")
    return True


def prove_det(row, name, target, timeout, design="det"):
    """Synthesize the mutated module alone and prove the netlist equal to the original RTL."""
    top = os.path.splitext(os.path.basename(row["file"]))[0]
    if design == "eq":
        # Every file of the list, since a unit may hold units of its own
        with open(os.path.join(ROOT, "rtl", "eq", "brd_eq.f")) as handle:
            sources = [line.split("//")[0].strip() for line in handle]
        sources = [source for source in sources if source and not source.endswith("brd_eq_top.sv")]
        sdc = EQ_SDC
    else:
        sources = [os.path.join("rtl", "det", "brd_det_pkg.sv"), row["file"]]
        sdc = DET_SDC
    for list_name, folder in (("mutant.f", os.path.join(target, "rtl")), ("reference.f", rtl_folder())):
        with open(os.path.join(target, list_name), "w") as handle:
            for source in sources:
                handle.write(os.path.join(folder, os.path.relpath(source, "rtl")) + "\n")
    log = os.path.join(target, "run.log")
    common = [f"TOP={top}", f"SYN_SDC={sdc}", f"BUILD_DIR={target}/build", "JOBS=2"]
    started = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(["make", "--no-print-directory", "synth",
                                     f"DEFAULT_RTL_LISTS={target}/mutant.f"] + common,
                                    cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
            if result.returncode != 0:
                return f"FAIL {name}: synthesis of the mutant failed, see {log}"
            # -o keeps the mutant netlist; the reference is the original RTL
            result = subprocess.run(["make", "--no-print-directory", "-o", "synth", "equiv",
                                     f"DEFAULT_RTL_LISTS={target}/reference.f"] + common,
                                    cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return f"FAIL {name}: wall-clock time-out, no proof"
    if result.returncode != 0:
        return f"FAIL {name}: not proved equivalent, see {log}"
    return f"PASS {name}: proved equivalent to {top} in {time.time() - started:.0f} s"


def formal_engine(row):
    """The SymbiYosys engine line of a formal row: its plusargs column, or k-induction by default."""
    engine = row["plusargs"].strip()
    return "smtbmc bitwuzla" if engine in ("", "-") else engine


def prove_det_formal(row, name, target, timeout, design="det"):
    """Prove the mutated module equal to the original in a miter, from reset.

    The seed column gives the depth, the plusargs column the engine ('-' for
    k-induction with smtbmc and bitwuzla)."""
    top = os.path.splitext(os.path.basename(row["file"]))[0]
    folder = os.path.join(target, "formal")
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(target, row["file"])) as handle:
        mutant = re.sub(rf"^module {top}$", f"module {top}_mutant", handle.read(), flags=re.M)
    if f"module {top}_mutant" not in mutant:
        return f"FAIL {name}: no line 'module {top}' to rename in the mutated copy"
    with open(os.path.join(folder, f"{top}_mutant.sv"), "w") as handle:
        handle.write(mutant)
    if design == "eq":
        # Every file of the list but the top, since a unit may hold units of its own
        with open(os.path.join(ROOT, "rtl", "eq", "brd_eq.f")) as handle:
            listed = [line.split("//")[0].strip() for line in handle]
        sources = [os.path.join(rtl_folder(), os.path.relpath(source, "rtl")) for source in listed
                   if source and not source.endswith("brd_eq_top.sv")]
    else:
        sources = [os.path.join(rtl_folder(), "det", "brd_det_pkg.sv"),
                   os.path.join(rtl_folder(), os.path.relpath(row["file"], "rtl"))]
    sources += [os.path.join(folder, f"{top}_mutant.sv"), os.path.join(ROOT, row["list"])]
    miter = os.path.splitext(os.path.basename(row["list"]))[0]
    with open(os.path.join(folder, "proof.sby"), "w") as handle:
        handle.write("[options]\nmode prove\ndepth {}\n\n[engines]\n{}\n\n[script]\n".format(
            row["seed"], formal_engine(row)))
        handle.write("read_slang {} --top {}\n".format(" ".join(os.path.basename(path) for path in sources), miter))
        handle.write(f"prep -top {miter}\nflatten\nopt -full\n\n[files]\n")
        handle.write("\n".join(sources) + "\n")
    log = os.path.join(target, "run.log")
    started = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run([os.environ.get("SBY", "sby"), "-f", "proof.sby"], cwd=folder,
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return f"FAIL {name}: wall-clock time-out, no proof"
    with open(log) as handle:
        text = handle.read()
    if result.returncode != 0 or "DONE (PASS" not in text:
        return f"FAIL {name}: not proved equivalent, see {log}"
    return f"PASS {name}: proved equivalent to {top} by {formal_engine(row)} at depth {row['seed']} " \
        f"in {time.time() - started:.0f} s"


def run_det(row, timeout, design="det"):
    """Detector or equalizer row: its bench and file list run as a unit test on the copy, or its proof."""
    test = f"{row['bench']} {os.path.basename(row['list'])} {row['seed']} {row['plusargs']}".strip()
    block = "detector" if design == "det" else "equalizer"
    name = f"{block} mutant {row['id']} ({row['unit']} {row['file']}:{row['line']})"
    target = os.path.join(ROOT, build_dir(), "mutants", design, f"m{row['id']}")
    if row["bench"] == "waived":
        return f"WAIVED {name}: {row['note']}"
    if not apply_det(row, target):
        return f"FAIL {name}: the line is gone"
    if row["bench"] == "equivalence":
        return prove_det(row, name, target, timeout, design)
    if row["bench"] == "formal":
        return prove_det_formal(row, name, target, timeout, design)
    log = os.path.join(target, "run.log")
    started = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(
                ["make", "--no-print-directory", "unit", f"TB={row['bench']}",
                 f"FLIST={target}/{os.path.basename(row['list'])}", f"SEED={row['seed']}",
                 f"PLUSARGS={row['plusargs']}", f"BUILD_DIR={target}/build"],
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
        return f"PASS {name}: killed by {test} in {seconds:.0f} s"
    return f"FAIL {name}: survived {test}"


def run_one(row, timeout):
    """Apply one row to a copy and run its test; the cycle watchdog counts, a time-out does not."""
    name = f"mutant {row['id']} ({row['unit']} {row['file']}:{row['line']})"
    target = os.path.join(ROOT, build_dir(), "mutants", f"m{row['id']}")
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


# Block name, item prefix of make test and the item of a missing table
BLOCKS = {
    "decoder": ("decoder", "40-mutant", "39-mutant-table"),
    "det": ("detector", "41-det-mutant", "39-det-mutant-table"),
    "eq": ("equalizer", "42-eq-mutant", "39-eq-mutant-table"),
}

VERDICTS = {
    "killed": "killed",
    "checker": "proved by the equivalence checker",
    "miter": "proved by a miter",
    "waived": "waived",
    "survived": "survived",
}

RESULT_LINE = re.compile(r"^(PASS|FAIL|WAIVED) (?:(detector|equalizer) )?mutant (\d+) \([^)]*\): (.*)$")


def verdict_of(line):
    """Block, row id and verdict of a result line of run, or None for any other line."""
    match = RESULT_LINE.match(line.rstrip())
    if not match:
        return None
    status, block, row_id, text = match.groups()
    if status == "WAIVED":
        verdict = "waived"
    elif status == "FAIL":
        verdict = "survived"
    elif text.startswith("killed by "):
        verdict = "killed"
    elif re.fullmatch(r"proved equivalent to \S+ by .+ at depth \d+ in \d+ s", text):
        verdict = "miter"
    elif re.fullmatch(r"proved equivalent to \S+ in \d+ s", text):
        verdict = "checker"
    else:
        return None
    return block or "decoder", verdict, row_id


def count_line(design, rows, tally, known=None, not_run=None):
    parts = [f"{rows} row" + ("" if rows == 1 else "s")]
    for kind, words in list(VERDICTS.items()) + ([("not run", "not run")] if not_run is not None else []):
        number = not_run if kind == "not run" else tally[kind]
        part = f"{number} {words}"
        if known and known.get(kind):
            part += f" ({known[kind]} known)"
        parts.append(part)
    return f"{BLOCKS[design][0]} mutants: " + ", ".join(parts)


def run(args):
    rows = read_table(args.design)
    units = set(args.units.split(",")) if args.units else set({"det": DET_UNITS, "eq": EQ_UNITS}.get(args.design, UNITS))
    selected = [row for row in rows if row["unit"] in units]
    if args.ids:
        wanted = set(args.ids.split(","))
        selected = [row for row in selected if row["id"] in wanted]
    if not selected:
        print("no mutants selected")
        return 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.design == "decoder":
            results = list(pool.map(lambda row: run_one(row, args.timeout), selected))
        else:
            results = list(pool.map(lambda row: run_det(row, args.timeout, args.design), selected))
    for line in results:
        print(line)
    # A line of no known form counts as a survivor
    tally = {kind: 0 for kind in VERDICTS}
    for line in results:
        verdict = verdict_of(line)
        tally[verdict[1] if verdict else "survived"] += 1
    print(count_line(args.design, len(results), tally))
    return 0 if tally["survived"] == 0 else 1


def logged_verdict(log, design, row_id):
    """Verdict of one row from its item log, or None and the reason it has none."""
    if not os.path.exists(log):
        return None, f"no log {log}"
    with open(log, errors="replace") as handle:
        found = [verdict_of(line) for line in handle]
    found = [verdict for block, verdict, number in filter(None, found)
             if block == BLOCKS[design][0] and number == row_id]
    if not found:
        return None, f"no result line in {log}"
    if len(found) > 1:
        return None, f"{len(found)} result lines in {log}"
    return found[0], ""


def item_known(logs, item):
    description = os.path.join(logs, "items", item + ".item")
    if not os.path.exists(description):
        return False
    with open(description) as handle:
        return handle.read().split("\n")[2:3] == ["known"]


def failed_alone(logs, item):
    """Whether an item failed and is not known, so that the summary already counts it as failed."""
    if item_known(logs, item) or not os.path.exists(os.path.join(logs, "items", item + ".item")):
        return False
    result = os.path.join(logs, item + ".res")
    if not os.path.exists(result):
        return True
    with open(result) as handle:
        return handle.read().split()[:1] != ["PASS"]


def counts(args):
    uncounted = []
    for design, (block, prefix, table_item) in BLOCKS.items():
        table = table_of(design)
        if not os.path.exists(table):
            print(f"{block} mutants: no table {os.path.relpath(table, ROOT)}")
            uncounted.append(table_item)
            continue
        rows = read_table(design)
        tally = {kind: 0 for kind in VERDICTS}
        known = {}
        missing = []
        for row in rows:
            item = f"{prefix}-{int(row['id']):03d}"
            verdict, reason = logged_verdict(os.path.join(args.logs, item + ".log"), design, row["id"])
            if verdict is None:
                missing.append(f"    {block} mutant {row['id']} not run: {reason}")
                uncounted.append(item)
                verdict = "not run"
            else:
                tally[verdict] += 1
            if item_known(args.logs, item):
                known[verdict] = known.get(verdict, 0) + 1
        print(count_line(design, len(rows), tally, known, len(missing)))
        for line in missing:
            print(line)
    # Exit status 3 tells the summary that every row left out failed its own item
    if not uncounted:
        return 0
    return 3 if all(failed_alone(args.logs, item) for item in uncounted) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="brd")
    draw_parser.add_argument("--cfg", default="z32_p8")
    draw_parser.add_argument("--test", default="mixed")
    draw_parser.add_argument("--test-seed", default="")
    draw_parser.add_argument("--bench", default="")
    draw_parser.add_argument("--list", default="")
    draw_parser.add_argument("--plusargs", default="")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    counts_parser = sub.add_parser("counts")
    counts_parser.add_argument("--logs", default=os.path.join(build_dir(), "test"),
                               help="folder of the item logs of make test or make ci")
    for command_parser in (draw_parser, run_parser):
        command_parser.add_argument("--design", choices=("decoder", "det", "eq"), default="decoder")
        command_parser.add_argument("--table", default="", help="a table to use instead of the design's own")
    args = parser.parse_args()
    if args.command == "counts":
        return counts(args)
    if args.table:
        TABLE_OVERRIDE[args.design] = os.path.abspath(args.table)
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
