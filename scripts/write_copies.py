#!/usr/bin/env python3
"""Check that each channel buffer has its own write registers in a synthesized netlist.

The registers of brd_in's gen_write[b] are counted by name, and the input cone
of every channel-buffer macro is traced back to registers, which must all
belong to the macro's own buffer.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

FIELDS = ("valid", "word", "pair", "symbol")

INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\((.*?)\)\s*(?:,|$)", re.S)
NET = re.compile(r"\\\S+|[\w$\[\].]+")
ASSIGN = re.compile(r"^\s*assign\s+(\S+)\s*=\s*(\S+)\s*;", re.M)
COPY = re.compile(r"gen_write\[(\d+)\]\.(" + "|".join(FIELDS) + r")_s1(?:\[(\d+)\])?")
BANK = re.compile(r"gen_buffer\[(\d+)\]\.gen_bank\[\d+\]")
BUFFER_COUNT = re.compile(r"localparam\s+int\s+NUM_CH_BUF\s*=\s*(\d+)\s*;")

# ASAP7 cells and the fakeram macros
REGISTER_CELL = re.compile(r"^DFF")
MACRO_CELL = re.compile(r"^fakeram")
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L", "rd_out"}
MACRO_INPUT_PINS = ("wd_in", "addr_in", "we_in", "ce_in")


def buffer_count(package):
    match = BUFFER_COUNT.search(package.read_text())
    if not match:
        sys.exit(f"{package}: no NUM_CH_BUF")
    return int(match.group(1))


def read_netlist(path):
    """Return the instances by name as (cell, {pin: nets}) and the driver of each net."""
    text = path.read_text()
    instances = {}
    drivers = {}
    for match in INSTANCE.finditer(text):
        cell, name, body = match.groups()
        if cell in ("module", "input", "output", "wire", "assign"):
            continue
        pins = {}
        for pin in PIN.finditer(body):
            pins[pin.group(1)] = [net for net in NET.findall(pin.group(2))
                                  if not re.match(r"^\d+'", net)]
        name = name.lstrip("\\")
        instances[name] = (cell, pins)
        for pin, nets in pins.items():
            if pin in OUTPUT_PINS:
                for net in nets:
                    drivers[net] = name
    for match in ASSIGN.finditer(text):
        drivers.setdefault(match.group(1), match.group(2))
    return instances, drivers


def count_copies(instances, buffers, label):
    bits = defaultdict(set)
    for name, (cell, _) in instances.items():
        match = COPY.search(name)
        if match and REGISTER_CELL.match(cell):
            buffer, field, bit = match.groups()
            bits[int(buffer), field].add(int(bit) if bit is not None else 0)

    problems = []
    found = sorted({buffer for buffer, _ in bits})
    if found != list(range(buffers)):
        problems.append(f"write registers of buffers {found}, expected 0 to {buffers - 1}")
    total = 0
    for buffer in range(buffers):
        counts = [len(bits[buffer, field]) for field in FIELDS]
        total += sum(counts)
        figures = ", ".join(f"{field} {count}" for field, count in zip(FIELDS, counts))
        print(f"{label}: buffer {buffer}: {sum(counts)} write registers ({figures})")
        for field, count in zip(FIELDS, counts):
            if count == 0:
                problems.append(f"buffer {buffer} has no {field} register")
            elif bits[buffer, field] != bits[0, field]:
                problems.append(f"buffer {buffer} holds other {field} bits than buffer 0")
    print(f"{label}: {total} write registers in {buffers} buffers")
    return problems


def registers_behind(nets, instances, drivers):
    """Registers and macros that drive the given nets through logic."""
    found = set()
    seen = set()
    stack = list(nets)
    while stack:
        net = stack.pop()
        if net in seen:
            continue
        seen.add(net)
        driver = drivers.get(net)
        if driver is None:
            continue
        if driver not in instances:
            stack.append(driver)
            continue
        cell, pins = instances[driver]
        if REGISTER_CELL.match(cell) or MACRO_CELL.match(cell):
            found.add(driver)
            continue
        for pin, pin_nets in pins.items():
            if pin not in OUTPUT_PINS:
                stack.extend(pin_nets)
    return found


def check_cones(instances, drivers, buffers, label):
    problems = []
    macros = defaultdict(int)
    for name, (cell, pins) in instances.items():
        bank = BANK.search(name)
        if not bank or not MACRO_CELL.match(cell):
            continue
        buffer = int(bank.group(1))
        macros[buffer] += 1
        nets = [net for pin in MACRO_INPUT_PINS for net in pins.get(pin, [])]
        copies = {int(COPY.search(register).group(1))
                  for register in registers_behind(nets, instances, drivers)
                  if COPY.search(register)}
        if copies != {buffer}:
            problems.append(f"macro {name} is written from the registers of buffers {sorted(copies)}")
    if sorted(macros) != list(range(buffers)):
        problems.append(f"channel-buffer macros of buffers {sorted(macros)}, expected 0 to {buffers - 1}")
    print(f"{label}: {sum(macros.values())} channel-buffer macros, "
          f"each written only from the registers of its own buffer: {'no' if problems else 'yes'}")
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
        instances, drivers = read_netlist(netlist)
        problems = count_copies(instances, buffers, netlist)
        problems += check_cones(instances, drivers, buffers, netlist)
        for problem in problems:
            print(f"{netlist}: {problem}")
        failed = failed or bool(problems)
    if failed:
        print("the channel buffers do not have one copy of the write registers each")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
