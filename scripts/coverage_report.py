#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from merged coverage counts."""

import argparse
import fnmatch
import re
import shlex
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ("in", "mem", "vnu", "cnu", "sched", "term", "out")
DET_UNITS = ("in", "bmu", "acs", "slots", "fwd", "bwd", "soft", "engine", "out", "regs")
# brd_eq_top and brd_eq_core hold only instances, so they have no points of their own
EQ_UNITS = ("in", "nco", "window", "interp", "fir", "lms", "ted", "zps", "sync", "out", "out_fifo", "regs")
DESIGN_UNITS = {
    "decoder": [f"brd_{unit}" for unit in UNITS],
    "detector": [f"brd_det_{unit}" for unit in DET_UNITS],
    "equalizer": [f"brd_eq_{unit}" for unit in EQ_UNITS],
}
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
FUNCTION_START = re.compile(r"^\s*function\b.*?\b(\w+)\s*\(")
FUNCTION_END = re.compile(r"^\s*endfunction\b")
FUNCTION_RANGES = {}


class Point:
    def __init__(self, keys, count):
        self.file = keys.get("f", "")
        self.line = int(keys.get("l", "0"))
        self.column = int(keys.get("n", "0"))
        self.kind = keys.get("t", "")
        self.comment = keys.get("o", "")
        self.name = keys.get("h", "")
        self.bin_type = keys.get("bin_type", "")
        self.span = parse_span(keys.get("S", ""))
        self.count = count

    def key(self):
        # Bins of a covergroup share a line and column, so their name tells them apart
        name = self.name if self.kind == "covergroup" else ""
        return (self.file, self.line, self.column, self.kind, self.comment, name)

    def lines(self):
        return self.span if self.span else [self.line]

    def label(self):
        if self.kind == "covergroup":
            return f"{self.file}:{self.line} {self.name}"
        return f"{self.file}:{self.line} {self.comment}"


def parse_span(text):
    lines = []
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_counts(path):
    """Counts of one coverage file by the whole key, as the merge sees them."""
    counts = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    try:
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text or text.startswith("#"):
                    continue
                match = pattern.match(text)
                if not match or "\x01f\x02" not in match.group(1) or "\x01t\x02" not in match.group(1):
                    sys.exit(f"{path}:{number}: line not understood: {text[:80]!r}")
                counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
    except (OSError, UnicodeDecodeError) as error:
        sys.exit(f"{path}: cannot read: {error}")
    if not counts:
        sys.exit(f"{path}: no coverage points")
    return counts


def to_points(counts):
    """Points of a set of counts, summed over instances."""
    points = {}
    for text, count in counts.items():
        keys = {}
        for field in text.split("\x01"):
            if field:
                name, _, value = field.partition("\x02")
                keys[name] = value
        point = Point(keys, count)
        known = points.get(point.key())
        if known:
            known.count += point.count
        else:
            points[point.key()] = point
    return list(points.values())


class Exclusion:
    def __init__(self, where, text, reason, origin):
        self.files = where
        self.origin = origin
        self.reason = reason
        self.regex = None
        self.function = None
        self.first = self.last = None
        self.arm = None
        # A point reached only in the first cycle, before an asynchronous reset
        # that the random start left low without an edge has been seen, may be
        # hit; its hits are listed, and a checker assertion must cover the rest.
        self.before_reset = text.endswith("~reset")
        if self.before_reset:
            text = text[:-len("~reset")]
        if "@" in text and not text.endswith("/"):
            text, _, self.arm = text.rpartition("@")
        if text.startswith("/") and text.endswith("/") and len(text) > 2:
            self.regex = re.compile(text[1:-1])
        elif text.startswith("function:"):
            self.function = text.partition(":")[2]
        elif text != "*":
            first, _, last = text.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                sys.exit(f"{origin}: lines must be *, N, N-M, /regex/ or function:name, then @arm and ~reset if wanted, "
                         f"not {text!r}")
            self.first, self.last = int(first), int(last or first)
        self.used = 0

    def matches(self, point, source):
        if not fnmatch.fnmatch(point.file, self.files):
            return False
        # The arm of a covergroup point is its bin's name
        arm = point.name if point.kind == "covergroup" else point.comment
        if self.arm and arm != self.arm:
            return False
        if self.regex:
            return bool(self.regex.search(source.get(point.file, {}).get(point.line, "")))
        if self.function:
            return any(first <= point.line <= last for first, last in functions(source, point.file, self.function))
        if self.first is None:
            return True
        return self.first <= point.line <= self.last


def functions(source, path, name):
    """Line ranges of the functions of a file whose name matches a glob."""
    if (path, name) in FUNCTION_RANGES:
        return FUNCTION_RANGES[(path, name)]
    ranges = FUNCTION_RANGES.setdefault((path, name), [])
    start = None
    for number, text in sorted(source.get(path, {}).items()):
        match = FUNCTION_START.match(text)
        if match and fnmatch.fnmatchcase(match.group(1), name):
            start = number
        elif start is not None and FUNCTION_END.match(text):
            ranges.append((start, number))
            start = None
    return ranges


def statement_text(lines):
    """Each line of a file joined with the lines that follow it up to a semicolon."""
    numbers = sorted(lines)
    text = {}
    for index, number in enumerate(numbers):
        parts = []
        for following in numbers[index:index + 20]:
            parts.append(lines[following].strip())
            if ";" in lines[following]:
                break
        text[number] = " ".join(parts)
    return text


def read_exclusions(path, exclusions):
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            origin = f"{path}:{number}"
            fields = text.split(None, 2)
            if len(fields) < 3 or len(fields[2].strip()) < 10:
                sys.exit(f"{origin}: an exclusion needs a file, lines and a written reason")
            exclusions.append(Exclusion(fields[0], fields[1], fields[2].strip(), origin))


def unit_of(path):
    name = Path(path).stem
    # Each detector module is a unit of its own
    if name.startswith("brd_det_"):
        return name
    if name.startswith("brd_eq_"):
        return name
    for unit in UNITS:
        if name == f"brd_{unit}" or name.startswith(f"brd_{unit}_"):
            return f"brd_{unit}"
    return "shared"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(points):
    """Covered and coverable lines and branches of a set of points."""
    line_hits = {}
    for point in points:
        for line in point.lines():
            where = (point.file, line)
            line_hits[where] = line_hits.get(where, False) or point.count > 0
    branches = [point for point in points if point.kind == "branch" or point.comment in ARMS]
    return (
        sum(line_hits.values()),
        len(line_hits),
        sum(1 for point in branches if point.count > 0),
        len(branches),
    )


def split(points, exclusions, source):
    """Points left after the exclusions, and the excluded ones with their rule."""
    counted = []
    excluded = []
    for point in points:
        rule = next((rule for rule in exclusions if rule.matches(point, source)), None)
        if rule:
            excluded.append((point, rule))
        else:
            counted.append(point)
    return counted, excluded


def summary(points):
    lh, lt, bh, bt = figures(points)
    return f"lines {lh}/{lt} {percent(lh, lt):5.1f}%, branches {bh}/{bt} {percent(bh, bt):5.1f}%"


def group_of(run):
    """Build folder of a run file, which names its configuration or bench."""
    return Path(run).parent.parent.name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="*", help="coverage files of the runs")
    parser.add_argument("--merge-command", required=True, help="merge command, output and inputs follow")
    parser.add_argument("--merged", required=True, help="merged coverage file to write")
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--exclusions", action="append", required=True, help="exclusion file, may be repeated")
    parser.add_argument("--expect", action="append", default=[], choices=sorted(DESIGN_UNITS),
                        help="design whose every unit must have counts")
    parser.add_argument("--cover-waivers", action="append", default=[],
                        help="cover points that no run can reach, in the format of the exclusions")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--count-limit", type=int, default=10**8,
                        help="highest believable count of one cover point in one run")
    parser.add_argument("--report", help="file for the list of uncovered lines and branches")
    parser.add_argument("--files", action="store_true", help="one line per file as well")
    args = parser.parse_args()

    if not args.runs:
        sys.exit("no coverage files to merge")
    problems = []

    # Every run file on its own, so that a bad one is named. Verilator has
    # written the bins of a covergroup with two instances from unset memory, so
    # a count that no run could reach marks the file as corrupt.
    groups = defaultdict(dict)
    for run in args.runs:
        counts = read_counts(run)
        for text, count in counts.items():
            if "\x01t\x02covergroup" in text and count > args.count_limit:
                point = to_points({text: count})[0]
                problems.append(f"{run}: count {count} of {point.label()} is beyond any run, the file is corrupt")
        merged = groups[group_of(run)]
        for text, count in counts.items():
            merged[text] = merged.get(text, 0) + count

    Path(args.merged).unlink(missing_ok=True)
    command = shlex.split(args.merge_command) + [args.merged] + args.runs
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not Path(args.merged).is_file():
        sys.stdout.write(result.stdout + result.stderr)
        sys.exit(f"merge of {len(args.runs)} coverage files failed")

    points = to_points(read_counts(args.merged))
    prefix = args.rtl_dir.rstrip("/") + "/"

    def is_code(point):
        return point.file.startswith(prefix) and point.kind in ("line", "branch")

    code = [p for p in points if is_code(p)]
    covers = [p for p in points if p.kind in ("user", "covergroup")]
    if not code:
        sys.exit(f"no line or branch counts of {prefix} in {args.merged}")

    # Source text for the patterns and the report
    source = {}
    for name in sorted({p.file for p in code} | {p.file for p in covers if args.cover_waivers}):
        with open(name, encoding="utf-8") as handle:
            source[name] = dict(enumerate((text.rstrip() for text in handle), 1))

    # Exclusions
    exclusions = []
    for path in args.exclusions:
        read_exclusions(path, exclusions)
    # A rule counts as used where an earlier rule took the point, so that each
    # design's file holds its own rule for code they share
    counted, excluded = split(code, exclusions, source)
    for point, _ in excluded:
        for rule in exclusions:
            if rule.matches(point, source):
                rule.used += 1
    for rule in exclusions:
        if not rule.used:
            problems.append(f"{rule.origin}: exclusion matches no coverage point")
    for point, rule in excluded:
        if point.count > 0 and rule.before_reset:
            print(f"{rule.origin}: excluded point {point.file}:{point.line} {point.comment} "
                  f"was hit {point.count} times before reset")
        elif point.count > 0:
            problems.append(f"{rule.origin}: excluded point {point.file}:{point.line} {point.comment} "
                            f"was hit {point.count} times")

    # Figures of each configuration or bench, then merged
    width = max(len(name) for name in groups)
    print("before and after exclusions")
    for name in sorted(groups):
        group_code = [p for p in to_points(groups[name]) if is_code(p)]
        runs = sum(1 for run in args.runs if group_of(run) == name)
        print(f"{name:<{width}}  before: {summary(group_code)}  ({runs} runs)")
        print(f"{'':<{width}}  after:  {summary(split(group_code, exclusions, source)[0])}")
    print(f"{'merged':<{width}}  before: {summary(code)}  ({len(args.runs)} runs)")
    print(f"{'':<{width}}  after:  {summary(counted)}")
    print()

    # Figures by unit and file, before and after exclusions. Every unit must
    # reach the minimum on its own.
    before_unit = defaultdict(list)
    after_unit = defaultdict(list)
    before_file = defaultdict(list)
    after_file = defaultdict(list)
    for point in code:
        before_unit[unit_of(point.file)].append(point)
        before_file[point.file].append(point)
    for point in counted:
        after_unit[unit_of(point.file)].append(point)
        after_file[point.file].append(point)
    for design in args.expect:
        for unit in DESIGN_UNITS[design]:
            if unit not in before_unit:
                problems.append(f"no line or branch counts of {unit} ({design})")
    order = DESIGN_UNITS["decoder"] + DESIGN_UNITS["detector"] + DESIGN_UNITS["equalizer"]
    units = [u for u in order if u in before_unit] + sorted(u for u in before_unit if u not in order)
    rows = [(unit, before_unit[unit], after_unit[unit], True) for unit in units]
    if args.files:
        rows += [(name, before_file[name], after_file[name], False) for name in sorted(before_file)]
    rows.append(("total", code, counted, True))
    width = max(len(name) for name, *_ in rows)

    def cells(group):
        lh, lt, bh, bt = figures(group)
        return f"{lh:>5}/{lt:<5} {percent(lh, lt):5.1f}%  {bh:>5}/{bt:<5} {percent(bh, bt):5.1f}%"

    print(f"{'':<{width}}  {'before exclusions':^36}  {'after exclusions':^36}")
    print(f"{'unit':<{width}}  {'lines':^17}  {'branches':^17}  {'lines':^17}  {'branches':^17}")
    for name, before, after, judged in rows:
        print(f"{name:<{width}}  {cells(before)}  {cells(after)}")
        lh, lt, bh, bt = figures(after)
        if judged and name != "total" and (percent(lh, lt) < args.minimum or percent(bh, bt) < args.minimum):
            problems.append(f"{name}: lines {percent(lh, lt):.1f}%, branches {percent(bh, bt):.1f}% after exclusions, "
                            f"below {args.minimum:g}%")
    print(f"{len(excluded)} points excluded by {len(exclusions)} rules, {len(args.runs)} runs merged")
    print()

    # Cover statements and covergroup bins, each summed over its instances.
    # Ignored bins are listed but need no hit, and an illegal bin must stay at 0.
    # A waived point needs no hit and must never be hit. Its pattern is
    # matched against the whole statement, which starts on the point's line.
    waivers = []
    for path in args.cover_waivers:
        read_exclusions(path, waivers)
    statements = {name: statement_text(lines) for name, lines in source.items()}
    waived = {}
    for point in covers:
        rule = next((rule for rule in waivers if rule.matches(point, statements)), None)
        if rule:
            rule.used += 1
            waived[point.key()] = rule
            if point.count > 0:
                problems.append(f"{rule.origin}: waived cover point {point.label()} was hit {point.count} times")
    for rule in waivers:
        if not rule.used:
            problems.append(f"{rule.origin}: cover waiver matches no cover point")
    covers.sort(key=lambda p: (p.file, p.line, p.column, p.name, p.comment))
    needed = [p for p in covers if p.bin_type not in ("ignore", "illegal") and p.key() not in waived]
    missed = [p for p in needed if p.count == 0]
    illegal = [p for p in covers if p.bin_type == "illegal" and p.count > 0]
    properties = sum(1 for p in needed if p.kind == "user")
    print(f"cover points: {properties} cover statements and {len(needed) - properties} covergroup bins")
    missed_keys = {point.key() for point in missed}
    for point in covers:
        note = f" ({point.bin_type} bin)" if point.bin_type else ""
        if point.key() in waived:
            verdict = "waived"
            note += f" by {waived[point.key()].origin}"
        elif point.bin_type in ("ignore", "illegal"):
            verdict = "      "
        else:
            verdict = "MISSED" if point.key() in missed_keys else "hit   "
        print(f"  {verdict} {point.count:>10}  {point.label()}{note}")
    print(f"cover points: {len(needed) - len(missed)} of {len(needed)} hit, {len(waived)} waived")

    # Every uncovered line and branch, for the next tests
    if args.report:
        with open(args.report, "w", encoding="utf-8") as handle:
            for point in sorted(counted, key=lambda p: (p.file, p.line, p.column)):
                if point.count == 0:
                    text = source[point.file].get(point.line, "").strip()
                    handle.write(f"{point.file}:{point.line} {point.kind} {point.comment}: {text}\n")
            for point, rule in excluded:
                handle.write(f"excluded {point.file}:{point.line} {point.comment} "
                             f"count {point.count} by {rule.origin}\n")
        print(f"uncovered lines and branches are listed in {args.report}")

    lh, lt, bh, bt = figures(counted)
    if percent(lh, lt) < args.minimum:
        problems.append(f"line coverage {percent(lh, lt):.1f}% is below {args.minimum:g}%")
    if percent(bh, bt) < args.minimum:
        problems.append(f"branch coverage {percent(bh, bt):.1f}% is below {args.minimum:g}%")
    if not needed:
        problems.append("no cover point was counted")
    if missed:
        problems.append(f"{len(missed)} cover points never hit")
    for point in illegal:
        problems.append(f"illegal bin hit {point.count} times: {point.label()}")
    for problem in problems:
        print(f"FAILED: {problem}")
    if not problems:
        print("coverage PASSED")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
