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
    name = module.lstrip("\\")
    match = re.match(r"\$paramod\$[0-9a-f]+\\(\S+)", name)
    if match:
        return match.group(1)
    match = re.match(r"\$paramod\\(\w+)\\(.*)", name)
    if match:
        return f"{match.group(1)}({match.group(2)[:40]})"
    return name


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
        item = re.match(r"\s+(\d+)(?:\s+[0-9.]+)?\s+(\S+)$", line)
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

    kinds = [kind for kind, _ in KINDS]
    rows = []
    totals = defaultdict(int)
    for module, count in instances.items():
        row = defaultdict(int)
        for cell, number in modules[module]["cells"].items():
            if cell in modules:
                continue
            row[kind_of(cell)] += number * count
        local = sum(row.values())
        for kind in kinds:
            totals[kind] += row[kind]
        rows.append((local, module, count, row))

    print(f"{'module':52} {'inst':>5} {'cells':>9} " + " ".join(f"{kind:>8}" for kind in kinds))
    for local, module, count, row in sorted(rows, key=lambda entry: -entry[0])[:15]:
        print(f"{short_name(module)[:52]:52} {count:5} {local:9} "
              + " ".join(f"{row[kind]:8}" for kind in kinds))
    print(f"{'total':52} {'':5} {sum(totals.values()):9} "
          + " ".join(f"{totals[kind]:8}" for kind in kinds))


if __name__ == "__main__":
    main()
