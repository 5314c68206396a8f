#!/usr/bin/env python3
"""Count the write registers of each channel buffer in a synthesized netlist."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

FIELDS = ("valid", "word", "pair", "symbol")

# A register instance of brd_in's write stage, such as
# \u_in.gen_write[1].symbol_s1[37]$... at any depth of hierarchy
INSTANCE = re.compile(
    r"^\s*(\w+)\s+\\?(\S*?)gen_write\[(\d+)\]\.(" + "|".join(FIELDS) + r")_s1(?:\[(\d+)\])?\S*\s*\("
)
REGISTER_CELL = re.compile(r"^DFF")
BUFFER_COUNT = re.compile(r"localparam\s+int\s+NUM_CH_BUF\s*=\s*(\d+)\s*;")


def buffer_count(package):
    match = BUFFER_COUNT.search(package.read_text())
    if not match:
        sys.exit(f"{package}: no NUM_CH_BUF")
    return int(match.group(1))


def check(netlist, buffers):
    """Return the problems found and print the counts of each buffer."""
    bits = defaultdict(set)
    scopes = set()
    with netlist.open() as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if not match:
                continue
            cell, scope, buffer, field, bit = match.groups()
            if not REGISTER_CELL.match(cell):
                continue
            scopes.add(scope)
            bits[int(buffer), field].add(int(bit) if bit is not None else 0)

    problems = []
    if len(scopes) > 1:
        problems.append(f"write registers under several scopes: {sorted(scopes)}")
    found = sorted({buffer for buffer, _ in bits})
    if found != list(range(buffers)):
        problems.append(f"write registers of buffers {found}, expected 0 to {buffers - 1}")

    total = 0
    for buffer in range(buffers):
        counts = [len(bits[buffer, field]) for field in FIELDS]
        total += sum(counts)
        figures = ", ".join(f"{field} {count}" for field, count in zip(FIELDS, counts))
        print(f"{netlist}: buffer {buffer}: {sum(counts)} write registers ({figures})")
        for field, count in zip(FIELDS, counts):
            if count == 0:
                problems.append(f"buffer {buffer} has no {field} register")
            elif bits[buffer, field] != bits[0, field]:
                problems.append(f"buffer {buffer} holds other {field} bits than buffer 0")
    print(f"{netlist}: {total} write registers in {buffers} buffers")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlists", nargs="+", type=Path)
    parser.add_argument("--package", type=Path, default=Path("rtl/brd_pkg.sv"),
                        help="package that sets NUM_CH_BUF")
    args = parser.parse_args()

    buffers = buffer_count(args.package)
    failed = False
    for netlist in args.netlists:
        if not netlist.is_file():
            print(f"{netlist}: no netlist")
            failed = True
            continue
        for problem in check(netlist, buffers):
            print(f"{netlist}: {problem}")
            failed = True
    if failed:
        print("the write registers of the channel buffers are not one copy per buffer")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
