#!/usr/bin/env python3
"""Flow results table."""

import re
import sys
from pathlib import Path

# Instances of each unit in the node, by parameter of the build
STREAM_UNITS = {"resampler", "rotator", "pfb", "fft", "channel"}
BUILD_STREAMS = {"default": 4, "reduced": 2, "correlator": 4}
ECC_MERGES = 7

SYNTH_LINES = [
    ("title", r"Synthesis and slow-corner timing of unit (\S+) \((\S+)\) of the (\S+) build"),
    ("cells", r"Cells \(standard cells and macros\): (\d+)"),
    ("area", r"Cell area in um\^2, macros included: ([0-9.]+)"),
    ("macros", r"Macros: (\d+)"),
    ("macro_head", r"  macro\s+unit\s+count"),
    ("macro", r"  (fake\S+)\s+(\S+)\s+(\d+)"),
    ("slack_head", r"Worst setup slack per clock \(ps\):"),
    ("slack", r"  (core|ingest)\s+(-?[0-9.]+)"),
    ("failing", r"Failing setup endpoints: (\d+), total negative slack (-?[0-9.]+) ps"),
    ("through", r"Outputs reached from an input: (\d+)(?:, worst slack (-?[0-9.]+) ps)?"),
    ("unit_head", r"Failing endpoints by unit \(count, worst slack in ps\):"),
    ("unit_none", r"  none"),
    ("unit", r"  (\S+)\s+(\d+)\s+(-?[0-9.]+)"),
    ("paths_head", r"Ten worst setup paths:"),
    ("path_head", r"\s+slack_ps\s+clock\s+unit\s+startpoint -> endpoint"),
    ("path", r"\s+(-?[0-9.]+)\s+(core|ingest)\s+(\S+)\s+(.+) -> (.+)"),
    ("blank", r""),
]

PNR_LINES = [
    ("title", r"Routed timing of partition (\S+) \((\S+)\) of the (\S+) build"),
    ("cells", r"Cells: (\d+)"),
    ("macros", r"Macros: (\d+)"),
    ("nets", r"Signal nets: (\d+), unrouted: (\d+)"),
    ("drc", r"Router DRC violations: (\d+)"),
    ("corner", r"Corner (\S+): setup (-?[0-9.]+) ps, hold (-?[0-9.]+) ps"),
    ("blank", r""),
]


def fail(message):
    print(f"flow_table: ERROR {message}")
    sys.exit(1)


def parse(path, patterns):
    if not path.is_file():
        fail(f"missing report {path}")
    records = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for kind, pattern in patterns:
            match = re.fullmatch(pattern, line)
            if match:
                records.append((kind, match.groups()))
                break
        else:
            fail(f"{path}:{number}: unparsed line '{line}'")
    return records


def only(records, kind, path):
    found = [groups for name, groups in records if name == kind]
    if len(found) != 1:
        fail(f"{path}: expected one '{kind}' line, found {len(found)}")
    return found[0]


def run_figures(unit_dir):
    path = unit_dir / "synth_time.txt"
    if not path.is_file():
        fail(f"missing report {path}")
    text = path.read_text()
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not peak:
        fail(f"{path}: no wall time or peak memory")
    return wall.group(1), int(peak.group(1)) / 1e6


def instances(build, unit):
    if unit in STREAM_UNITS:
        return BUILD_STREAMS[build]
    if unit == "ecc_merge":
        return ECC_MERGES
    return 1


def synth_table(build_dir, units):
    build = build_dir.name
    print(f"Synthesis of the {build} build, worst setup slack at the slow corner (ps)")
    print(f"{'unit':14} {'inst':>4} {'cells':>9} {'macros':>6} {'core':>8} {'ingest':>8} "
          f"{'failing':>7} {'through':>7} {'wall':>8} {'peak GB':>7}")
    total_cells = 0
    total_macros = 0
    failing_units = []
    for unit in units:
        unit_dir = build_dir / unit
        path = unit_dir / "report.txt"
        print(f"flow_table: reading {path}", file=sys.stderr)
        records = parse(path, SYNTH_LINES)
        name, _, report_build = only(records, "title", path)
        if name != unit or report_build != build:
            fail(f"{path}: report of unit {name} of the {report_build} build")
        cells = int(only(records, "cells", path)[0])
        macros = int(only(records, "macros", path)[0])
        failing = int(only(records, "failing", path)[0])
        through = int(only(records, "through", path)[0])
        slack = dict(groups for kind, groups in records if kind == "slack")
        if "core" not in slack:
            fail(f"{path}: no slack of the core clock")
        if unit == "ingest" and "ingest" not in slack:
            fail(f"{path}: no slack of the ingest clock")
        wall, peak = run_figures(unit_dir)
        count = instances(build, unit)
        if failing > 0:
            failing_units.append(unit)
        total_cells += count * cells
        total_macros += count * macros
        print(f"{unit:14} {count:4} {cells:9} {macros:6} {float(slack['core']):8.1f} "
              f"{slack.get('ingest', '-'):>8} {failing:7} {through:7} {wall:>8} {peak:7.1f}")
    print(f"{'node':14} {'':4} {total_cells:9} {total_macros:6}")
    return failing_units


def pnr_table(build_dir, partitions):
    build = build_dir.name
    print(f"Place and route of the {build} build, worst slack after routing (ps)")
    print(f"{'partition':14} {'cells':>7} {'macros':>6} {'unrouted':>8} {'drc':>5} "
          f"{'WC setup':>8} {'WC hold':>8} {'BC setup':>8} {'BC hold':>8}")
    failing_partitions = []
    for partition in partitions:
        path = build_dir / partition / "pnr_report.txt"
        print(f"flow_table: reading {path}", file=sys.stderr)
        records = parse(path, PNR_LINES)
        name, _, report_build = only(records, "title", path)
        if name != partition or report_build != build:
            fail(f"{path}: report of partition {name} of the {report_build} build")
        cells = int(only(records, "cells", path)[0])
        macros = int(only(records, "macros", path)[0])
        _, unrouted = only(records, "nets", path)
        drc = int(only(records, "drc", path)[0])
        corners = {groups[0]: groups[1:] for kind, groups in records if kind == "corner"}
        for corner in ("WC", "BC"):
            if corner not in corners:
                fail(f"{path}: no results of corner {corner}")
        slacks = [float(value) for corner in ("WC", "BC") for value in corners[corner]]
        if int(unrouted) > 0 or drc > 0 or min(slacks) < 0:
            failing_partitions.append(partition)
        print(f"{partition:14} {cells:7} {macros:6} {unrouted:>8} {drc:5} "
              f"{corners['WC'][0]:>8} {corners['WC'][1]:>8} "
              f"{corners['BC'][0]:>8} {corners['BC'][1]:>8}")
    return failing_partitions


def main():
    if len(sys.argv) < 4 or sys.argv[1] not in ("synth", "pnr"):
        fail("usage: flow_table.py synth|pnr BUILD_DIR UNIT...")
    build_dir = Path(sys.argv[2])
    if sys.argv[1] == "synth":
        failing = synth_table(build_dir, sys.argv[3:])
    else:
        failing = pnr_table(build_dir, sys.argv[3:])
    if failing:
        print(f"flow_table: timing or routing fails in {' '.join(failing)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
