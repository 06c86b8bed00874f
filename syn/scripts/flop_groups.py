#!/usr/bin/env python3
"""Flop counts of a synthesized netlist, grouped by register (Q net without its bit index)."""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

MODULE = re.compile(r"^module\s+(\S+?)\s*\(")
CELL = re.compile(r"^\s*(DFF\w+)\s+(\S+)\s*\(")
Q_PIN = re.compile(r"\.QN?\((.*)\)")
INDEX = re.compile(r"\s*\[\d+\]")


def register_of(net, instance):
    """Register name of a flop: its Q net with indexes dropped, or its instance for an unnamed net."""
    name = net.strip().lstrip("\\")
    if not name or re.fullmatch(r"_\d+_", name):
        name = instance.lstrip("\\")
        name = re.sub(r"\$_?[A-Z]+_\w*$", "", name)
    return INDEX.sub("", name).strip()


def scope_of(module):
    """Instance path of a module kept by hierarchical synthesis (name$top.path), empty for the top."""
    module = module.lstrip("\\")
    if "$" not in module:
        return ""
    path = module.split("$", 1)[1]
    return path.split(".", 1)[1] + "." if "." in path else ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", type=int, default=20)
    args = parser.parse_args()

    if not args.netlist.is_file():
        print(f"flop_groups: {args.netlist} not found")
        return 1

    groups = Counter()
    total = 0
    cell = None
    scope = ""
    with args.netlist.open() as netlist:
        for line in netlist:
            module = MODULE.match(line)
            if module:
                scope = scope_of(module.group(1))
                continue
            match = CELL.match(line)
            if match:
                cell = match.group(2)
                continue
            if cell is not None:
                pin = Q_PIN.search(line)
                if pin:
                    groups[scope + register_of(pin.group(1), cell)] += 1
                    total += 1
                    cell = None
                elif line.strip().startswith(");"):
                    print(f"flop_groups: flop {cell} has no Q pin")
                    return 1

    if total == 0:
        print("flop_groups: no flop found")
        return 1
    print(f"flops {total} in {len(groups)} registers")
    print(f"{'flops':>7}  register")
    for name, count in groups.most_common(args.top):
        print(f"{count:7d}  {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
