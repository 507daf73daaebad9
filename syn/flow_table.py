#!/usr/bin/env python3
"""Flow results table."""

import os
import re
import sys
from pathlib import Path

# Instances of each unit in the node, by parameter of the build
STREAM_UNITS = {"resampler", "rotator", "pfb", "fft", "channel"}
BUILD_STREAMS = {"default": 4, "reduced": 2, "correlator": 4}
ECC_MERGES = 7

# Units with both clocks. Their reports must time the crossings, and a
# report of any other unit has no crossing to time, so it may leave the
# line out.
TWO_CLOCK_UNITS = {"ingest", "top"}
NO_CROSSINGS = ("0", None, "0")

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
    ("crossings", r"Crossings: (\d+) bounded(?:, worst slack (-?[0-9.]+) ps)?, (\d+) unlisted"),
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
    ("crossings", r"Corner (\S+) crossings: (\d+) bounded(?:, worst slack (-?[0-9.]+) ps)?, "
     r"(\d+) unlisted"),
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


def by_corner(records, kind, path):
    """The groups of each record of a kind, by corner, at most one a corner."""
    found = {}
    for record_kind, groups in records:
        if record_kind == kind:
            if groups[0] in found:
                fail(f"{path}: two {kind} results of corner {groups[0]}")
            found[groups[0]] = groups[1:]
    return found


def crossing_failed(unit, bounded, worst, unlisted):
    """A crossing without an exception, a bounded path over its bound, or a
    unit with both clocks that timed no bounded path."""
    if int(unlisted) > 0 or (worst or "").startswith("-"):
        return True
    return unit in TWO_CLOCK_UNITS and int(bounded) == 0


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


def macro_areas(records, path):
    """Liberty area of each macro type in a report."""
    platform = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7"
    areas = {}
    for kind, groups in records:
        if kind != "macro" or groups[0] in areas:
            continue
        liberty = platform / "lib/NLDM" / f"{groups[0]}.lib"
        if not liberty.is_file():
            fail(f"{path}: no Liberty file {liberty} for macro {groups[0]}")
        match = re.search(r"\barea\s*:\s*([0-9.]+)", liberty.read_text())
        if not match:
            fail(f"{liberty}: no area")
        areas[groups[0]] = float(match.group(1))
    return areas


def instances(build, unit):
    if unit in STREAM_UNITS:
        return BUILD_STREAMS[build]
    if unit == "ecc_merge":
        return ECC_MERGES
    return 1


def synth_table(build_dir, units, total):
    build = build_dir.name
    print(f"Synthesis of the {build} build, worst setup slack at the slow corner (ps), "
          f"areas in um^2")
    print(f"{'unit':20} {'inst':>4} {'cells':>9} {'macros':>6} {'cell area':>10} "
          f"{'macro area':>10} {'core':>8} {'ingest':>8} {'failing':>7} {'through':>7} "
          f"{'crossing':>8} {'wall':>8} {'peak GB':>7}")
    totals = {"cells": 0, "macros": 0, "cell_area": 0.0, "macro_area": 0.0}
    failing_units = []
    missing = []
    for unit in units:
        unit_dir = build_dir / unit
        path = unit_dir / "report.txt"
        print(f"flow_table: reading {path}", file=sys.stderr)
        if not path.is_file():
            print(f"{unit:20} no report {path}")
            missing.append(unit)
            continue
        records = parse(path, SYNTH_LINES)
        name, _, report_build = only(records, "title", path)
        if name != unit or report_build != build:
            fail(f"{path}: report of unit {name} of the {report_build} build")
        cells = int(only(records, "cells", path)[0])
        area = float(only(records, "area", path)[0])
        macros = int(only(records, "macros", path)[0])
        failing = int(only(records, "failing", path)[0])
        through = int(only(records, "through", path)[0])
        if unit in TWO_CLOCK_UNITS or any(kind == "crossings" for kind, _ in records):
            bounded, crossing_worst, unlisted = only(records, "crossings", path)
        else:
            bounded, crossing_worst, unlisted = NO_CROSSINGS
        slack = {}
        for kind, groups in records:
            if kind == "slack":
                if groups[0] in slack:
                    fail(f"{path}: two slack lines of clock {groups[0]}")
                slack[groups[0]] = groups[1]
        if "core" not in slack:
            fail(f"{path}: no slack of the core clock")
        if unit == "ingest" and "ingest" not in slack:
            fail(f"{path}: no slack of the ingest clock")

        # Split the area between standard cells and macros
        areas = macro_areas(records, path)
        listed = [(groups[0], int(groups[2])) for kind, groups in records if kind == "macro"]
        if sum(count for _, count in listed) != macros:
            fail(f"{path}: the macro list does not add up to {macros}")
        macro_area = sum(areas[macro] * count for macro, count in listed)
        cell_area = area - macro_area

        wall, peak = run_figures(unit_dir)
        count = instances(build, unit)
        if failing > 0 or slack["core"].startswith("-") or slack.get("ingest", "").startswith("-"):
            failing_units.append(unit)
        elif crossing_failed(unit, bounded, crossing_worst, unlisted):
            failing_units.append(unit)
        totals["cells"] += count * cells
        totals["macros"] += count * macros
        totals["cell_area"] += count * cell_area
        totals["macro_area"] += count * macro_area
        print(f"{unit:20} {count:4} {cells:9} {macros:6} {cell_area:10.0f} {macro_area:10.0f} "
              f"{float(slack['core']):8.1f} {slack.get('ingest', '-'):>8} {failing:7} "
              f"{through:7} {crossing_worst or '-':>8} {wall:>8} {peak:7.1f}")

    # Total the units of a build, each times its instances
    if total:
        bound = "at least " if missing else ""
        print(f"{'units':20} {'':4} {totals['cells']:9} {totals['macros']:6} "
              f"{totals['cell_area']:10.0f} {totals['macro_area']:10.0f}")
        print(f"flow_table: the {build} build has {bound}{totals['cells']} cells "
              f"({totals['macros']} macros), {bound}{totals['cell_area']:.0f} um^2 of standard "
              f"cells and {bound}{totals['macro_area']:.0f} um^2 of macros")
        print("flow_table: the total leaves out the top's own logic (reset synchronizers, "
              "response and event merges outside ebc_ecc_merge), which is synthesized only "
              "with the whole top (make synth-top)")
        if missing:
            print("flow_table: the total is a lower bound, because these units have no "
                  f"finished synthesis: {' '.join(missing)}")
    return failing_units + missing


def pnr_table(build_dir, partitions):
    build = build_dir.name
    print(f"Place and route of the {build} build, worst slack after routing (ps)")
    print(f"{'partition':14} {'cells':>7} {'macros':>6} {'unrouted':>8} {'drc':>5} "
          f"{'WC setup':>8} {'WC hold':>8} {'BC setup':>8} {'BC hold':>8} {'WC cross':>8} "
          f"{'BC cross':>8}")
    failing_partitions = []
    for partition in partitions:
        path = build_dir / partition / "pnr_report.txt"
        print(f"flow_table: reading {path}", file=sys.stderr)
        if not path.is_file():
            print(f"{partition:14} no report {path}")
            failing_partitions.append(partition)
            continue
        records = parse(path, PNR_LINES)
        name, _, report_build = only(records, "title", path)
        if name != partition or report_build != build:
            fail(f"{path}: report of partition {name} of the {report_build} build")
        cells = int(only(records, "cells", path)[0])
        macros = int(only(records, "macros", path)[0])
        _, unrouted = only(records, "nets", path)
        drc = int(only(records, "drc", path)[0])
        corners = by_corner(records, "corner", path)
        crossings = by_corner(records, "crossings", path)
        timed = partition in TWO_CLOCK_UNITS or len(crossings) > 0
        for corner in ("WC", "BC"):
            if corner not in corners:
                fail(f"{path}: no results of corner {corner}")
            if corner not in crossings:
                if timed:
                    fail(f"{path}: no crossing results of corner {corner}")
                crossings[corner] = NO_CROSSINGS

        # Count a slack printed as -0.0 as negative, because it was below zero before rounding
        slacks = [value for corner in ("WC", "BC") for value in corners[corner]]
        if int(unrouted) > 0 or drc > 0 or any(value.startswith("-") for value in slacks):
            failing_partitions.append(partition)
        elif any(crossing_failed(partition, *crossings[corner]) for corner in ("WC", "BC")):
            failing_partitions.append(partition)
        print(f"{partition:14} {cells:7} {macros:6} {unrouted:>8} {drc:5} "
              f"{corners['WC'][0]:>8} {corners['WC'][1]:>8} "
              f"{corners['BC'][0]:>8} {corners['BC'][1]:>8} "
              f"{crossings['WC'][1] or '-':>8} {crossings['BC'][1] or '-':>8}")
    return failing_partitions


def main():
    if len(sys.argv) < 4 or sys.argv[1] not in ("synth", "parts", "pnr"):
        fail("usage: flow_table.py synth|parts|pnr BUILD_DIR UNIT...")
    build_dir = Path(sys.argv[2])
    if sys.argv[1] != "pnr":
        total = sys.argv[1] == "synth" and len(sys.argv) > 4
        failing = synth_table(build_dir, sys.argv[3:], total)
    else:
        failing = pnr_table(build_dir, sys.argv[3:])
    if failing:
        print(f"flow_table: FAIL in {' '.join(failing)} (failing timing, routing or crossings, "
              "or no report)")
        sys.exit(1)


if __name__ == "__main__":
    main()
