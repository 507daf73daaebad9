#!/usr/bin/env python3
"""Group the small C++ files of a Verilator model."""

import os
import re
import sys

# Every compile loads the model's precompiled header, about 1.7 s of
# processor time for a top-level harness whatever the file's size, and most
# files are testbench classes of a few dozen lines. Files below SMALL lines
# are therefore included into units of up to GROUP lines, as Verilator's own
# __ALL.cpp does for the whole model, fast and slow lists apart because they
# compile with different flags and headers.
SMALL = 2000
GROUP = 20000


def read_lists(path):
    """Class lists of the model's make include file, by list name."""
    lists = {}
    current = None
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^(VM_CLASSES_FAST|VM_CLASSES_SLOW) \+= \\$", line)
            if match:
                current = lists.setdefault(match.group(1), [])
            elif current is not None and line.strip():
                current.append(line.strip().rstrip("\\").strip())
            else:
                current = None
    return lists


def count_lines(path):
    with open(path, errors="replace") as handle:
        return sum(1 for _ in handle)


def write_if_changed(path, text):
    # Keep an unchanged unit's time stamp, so that make does not rebuild it
    if os.path.isfile(path):
        with open(path) as handle:
            if handle.read() == text:
                return
    with open(path, "w") as handle:
        handle.write(text)


def group(directory, prefix, name, classes):
    """Return the classes with the small ones replaced by group units."""
    kept = []
    groups = []
    size = GROUP
    for item in classes:
        lines = count_lines(os.path.join(directory, item + ".cpp"))
        if lines >= SMALL:
            kept.append(item)
            continue
        if size + lines > GROUP:
            groups.append([])
            size = 0
        groups[-1].append(item)
        size += lines
    units = []
    for index, members in enumerate(groups):
        if len(members) == 1:
            kept.append(members[0])
            continue
        unit = f"{prefix}__group_{name}_{index}"
        text = "".join(f'#include "{member}.cpp"\n' for member in members)
        write_if_changed(os.path.join(directory, unit + ".cpp"), text)
        units.append(unit)
    return kept + units


def main():
    directory, prefix = sys.argv[1], sys.argv[2]
    lists = read_lists(os.path.join(directory, prefix + "_classes.mk"))
    words = []
    before = after = 0
    for variable, name in (("VM_CLASSES_FAST", "fast"), ("VM_CLASSES_SLOW", "slow")):
        classes = group(directory, prefix, name, lists.get(variable, []))
        before += len(lists.get(variable, []))
        after += len(classes)
        words.append(f"{variable}='{' '.join(classes)}'")

    # Report on stderr, because make reads the lists from stdout
    print(f"build: {directory} compiles {before} model files as {after} units", file=sys.stderr)
    print(" ".join(words))


if __name__ == "__main__":
    main()
