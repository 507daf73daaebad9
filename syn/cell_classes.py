#!/usr/bin/env python3
"""Cells of a unit by module and kind."""

import re
import sys
from collections import defaultdict

KINDS = [
    ("flop", r"(DFF|SDF|ASYNC_DFF|DHL|DLL|ICG)"),
    ("xor", r"X(N)?OR"),
    ("adder", r"(FA|HA|MAJ)"),
    ("ao_oa", r"(A|O)(A|O)I?\d"),
    ("gate", r"(N)?(AND|OR)\d"),
    ("buf_inv", r"(BUF|INV|HB)"),
    ("tie", r"TIE"),
    ("macro", r"fake"),
]


def fail(message):
    print(f"cell_classes: ERROR {message}")
    sys.exit(1)


def kind_of(cell):
    for kind, pattern in KINDS:
        if re.match(pattern, cell):
            return kind
    fail(f"no kind for cell {cell}")


def short_name(module):
    return module.lstrip("\\").split("$")[0]


def read_stat(path):
    modules = {}
    module = None
    target = None
    for line in open(path):
        header = re.match(r"=== (.+) ===", line)
        if header:
            module = header.group(1)
            if module == "design hierarchy":
                break
            modules[module] = {"cells": defaultdict(int), "children": defaultdict(int)}
            target = None
            continue
        item = re.match(r"\s+(\d+)(?:\s+\S+)?\s+(\S+)$", line)
        if module is None or not item:
            target = None
            continue
        name = item.group(2)
        if name in ("cells", "submodules"):
            target = "cells" if name == "cells" else "children"
        elif target:
            modules[module][target][name] += int(item.group(1))
    if not modules:
        fail(f"no module statistics in {path}")
    return modules


def main():
    if len(sys.argv) != 3:
        fail("usage: cell_classes.py SYNTH_STAT TOP")
    modules = read_stat(sys.argv[1])
    top = sys.argv[2]
    if top not in modules:
        fail(f"no module {top} in {sys.argv[1]}")

    # Count every module's instances from the top down
    instances = defaultdict(int)

    def walk(module, count):
        instances[module] += count
        for child, number in modules[module]["children"].items():
            if child in modules:
                walk(child, count * number)

    walk(top, 1)

    # Sum the uniquified copies of each module
    kinds = [kind for kind, _ in KINDS]
    groups = defaultdict(lambda: {"count": 0, "kinds": defaultdict(int)})
    for module, count in instances.items():
        group = groups[short_name(module)]
        group["count"] += count
        for cell, number in modules[module]["cells"].items():
            if cell not in modules:
                group["kinds"][kind_of(cell)] += number * count

    totals = defaultdict(int)
    rows = []
    for name, group in groups.items():
        for kind in kinds:
            totals[kind] += group["kinds"][kind]
        rows.append((sum(group["kinds"].values()), name, group))

    print(f"{'module':40} {'inst':>5} {'cells':>9} " + " ".join(f"{kind:>8}" for kind in kinds))
    for cells, name, group in sorted(rows, key=lambda row: -row[0])[:15]:
        print(f"{name[:40]:40} {group['count']:5} {cells:9} "
              + " ".join(f"{group['kinds'][kind]:8}" for kind in kinds))
    print(f"{'total':40} {'':5} {sum(totals.values()):9} "
          + " ".join(f"{totals[kind]:8}" for kind in kinds))

if __name__ == "__main__":
    main()
