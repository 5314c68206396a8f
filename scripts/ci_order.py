#!/usr/bin/env python3
"""Start order and dependencies of the make ci items, as make rules."""

import argparse
import sys
from pathlib import Path

# Expected seconds of an item that the times file does not name, by stage
STAGE_SECONDS = {
    "static checks": 60,
    "builds": 20,
    "unit tests": 20,
    "top tests": 60,
    "coverage": 60,
    "proofs": 150,
    "mutants": 60,
}
HEAVY_SECONDS = 300
# A coverage run takes about twice as long as the same line in the simulator
COVERAGE_FACTOR = 2


def read_items(item_dir):
    items = {}
    for path in sorted(Path(item_dir).glob("*.item")):
        lines = path.read_text().split("\n")
        if len(lines) < 6:
            sys.exit(f"{path}: expected label, command, known flag, limit, stage and dependencies")
        items[path.stem] = {"label": lines[0], "stage": lines[4], "after": lines[5].split()}
    return items


def read_times(path):
    times = {}
    if not path:
        return times
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        seconds, separator, label = line.partition("\t")
        if not separator or not seconds.isdigit():
            sys.exit(f"{path}:{number}: expected seconds, a tab and a label")
        times[label] = int(seconds)
    return times


def simulator_labels(label):
    """Labels that the same line has as a simulator item, for a coverage run."""
    words = label.split()
    if len(words) < 5 or words[0] != "coverage" or words[1] == "build":
        return []
    kind, first, second, rest = words[1], words[2], words[3], words[4:]
    if kind == "top":
        return [" ".join(["top", first, second] + rest)]
    line = " ".join(["unit", first, Path(second).stem] + rest)
    return [line, line + " +start_random"]


def expected_seconds(item, times, default):
    if item["label"] in times:
        return times[item["label"]]
    for label in simulator_labels(item["label"]):
        if label in times:
            return COVERAGE_FACTOR * times[label]
    return default


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("item_dir")
    parser.add_argument("--times", help="seconds and label of each item, tab-separated")
    parser.add_argument("--heavy", action="append", default=[],
                        help="id prefix of the items that build on several cores")
    parser.add_argument("--lanes", type=int, default=3, help="heavy items that may run at once")
    args = parser.parse_args()

    items = read_items(args.item_dir)
    times = read_times(args.times)
    for name, item in items.items():
        for other in item["after"]:
            if other not in items:
                sys.exit(f"item {name} waits for {other}, which is not an item")
        heavy = any(name.startswith(prefix) for prefix in args.heavy)
        item["heavy"] = heavy
        default = HEAVY_SECONDS if heavy else STAGE_SECONDS.get(item["stage"], 60)
        item["seconds"] = expected_seconds(item, times, default)

    # Each item ranks by the longest chain of expected time that it starts
    followers = {name: [] for name in items}
    for name, item in items.items():
        for other in item["after"]:
            followers[other].append(name)
    rank = {}

    def chain(name):
        if name not in rank:
            rank[name] = items[name]["seconds"] + max((chain(other) for other in followers[name]), default=0)
        return rank[name]

    for name in items:
        chain(name)
    order = sorted(items, key=lambda name: (-rank[name], name))

    # Heavy items share a few lanes, each waiting for the one before it in its
    # lane, so that their compile jobs do not all land at once
    lanes = [[0, None] for _ in range(max(args.lanes, 1))]
    for name in order:
        if not items[name]["heavy"]:
            continue
        lane = min(lanes, key=lambda entry: entry[0])
        if lane[1]:
            items[name]["after"].append(lane[1])
        lane[0] += items[name]["seconds"]
        lane[1] = name

    print("ITEM_ORDER := " + " ".join(order))
    for name in order:
        if items[name]["after"]:
            waits = " ".join(f"$(TEST_DIR)/{other}.res" for other in items[name]["after"])
            print(f"$(TEST_DIR)/{name}.res: {waits}")


if __name__ == "__main__":
    main()
