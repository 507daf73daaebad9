#!/usr/bin/env python3
# Coverage report of the default build

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


class ReportError(Exception):
    pass


def log(text):
    print(f"coverage: {text}", flush=True)


def build_files(file_list, seen=None):
    seen = set() if seen is None else seen
    files = []
    with open(file_list) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words or words[0].startswith("//") or words[0].startswith("#"):
                continue
            if words[0] == "-f" and len(words) == 2:
                if words[1] in seen:
                    continue
                seen.add(words[1])
                files += build_files(words[1], seen)
            elif len(words) == 1 and words[0].startswith(("-G", "+define+", "+incdir+", "-D")):
                continue
            elif len(words) == 1 and words[0].endswith((".sv", ".svh", ".v")):
                files.append(os.path.normpath(words[0]))
            else:
                raise ReportError(f"{file_list}:{number}: cannot parse '{raw.strip()}'")
    return files


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if line.startswith("# SystemC::Coverage-"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line[:120]}'")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise ReportError(f"{path}:{number}: cannot parse field '{item}'")
                fields[key] = value
            if "t" not in fields or "f" not in fields or "l" not in fields:
                raise ReportError(f"{path}:{number}: point without type, file or line")
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split(" | ")]
            if len(parts) != 4 or not all(parts) or not re.fullmatch(r"\w+", parts[2]):
                raise ReportError(f"{path}:{number}: expected 'files | source text | kind | reason'")
            exclusions.append({"files": parts[0], "text": parts[1], "kind": parts[2],
                               "reason": parts[3], "where": f"{path}:{number}", "hits": 0})
    return exclusions


def source_line(cache, path, number):
    if path not in cache:
        if not os.path.isfile(path):
            raise ReportError(f"source file {path} of a coverage point is missing")
        with open(path) as handle:
            cache[path] = handle.read().split("\n")
    lines = cache[path]
    if not 1 <= number <= len(lines):
        raise ReportError(f"{path}:{number}: coverage point past the end of the file")
    return lines[number - 1]


def declared_covergroups(folder):
    groups = {}
    for path in sorted(glob.glob(os.path.join(folder, "**", "*.sv*"), recursive=True)):
        with open(path) as handle:
            for name in re.findall(r"^\s*covergroup\s+(\w+)", handle.read(), re.M):
                groups[(os.path.normpath(path), name)] = True
    return groups


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--testbench", required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()
    failures = []

    # Merge the data files
    inputs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not inputs:
        raise ReportError(f"no coverage data in {args.data}, run the tests first")
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    log(f"merging {len(inputs)} data files into {merged}")
    for option, target in (("--write", merged), ("--write-info", os.path.join(args.out, "merged.info"))):
        run = subprocess.run([args.tool, option, target] + inputs, capture_output=True, text=True)
        if run.returncode != 0:
            raise ReportError(f"{args.tool} {option} failed: {run.stderr.strip()[:400]}")

    # Keep the line and branch points of the default build
    files = build_files(args.build)
    file_set = set(files)
    exclusions = read_exclusions(args.exclusions)
    bin_rules = [item for item in exclusions if item["kind"] == "bin"]
    exclusions = [item for item in exclusions if item["kind"] != "bin"]

    # Drop the folders that the exclusion file says are not units
    skipped = set()
    for rule in [item for item in exclusions if item["kind"] == "unit"]:
        exclusions.remove(rule)
        folder = rule["files"].rstrip("/")
        if not any(path.startswith(folder + "/") for path in files):
            failures.append(f"exclusion {rule['where']} names no folder of {args.build}")
        skipped.add(folder.split("/")[-1])
    units = sorted({path.split(os.sep)[1] for path in files} - skipped)
    log(f"{len(files)} files in {len(units)} units of {args.build}, {len(exclusions)} exclusions")
    points = read_points(merged)
    code = defaultdict(int)
    groups = defaultdict(int)
    cache = {}
    for fields, count in points:
        path = os.path.normpath(fields["f"])
        kind = fields["t"]
        if kind in ("line", "branch") and path in file_set and path.split(os.sep)[1] not in skipped:
            code[(path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))] += count
        elif kind == "covergroup":
            if "h" not in fields:
                raise ReportError(f"covergroup point without a bin name at {path}:{fields['l']}")
            # Verilator names a covergroup of a class __vlAnonCG_<name>
            group, _, bin_name = fields["h"].partition(".")
            groups[(path, re.sub(r"^__vlAnonCG_", "", group), bin_name)] += count

    # Apply the exclusions
    counted = {}
    for key, count in code.items():
        path, number, _, kind, arm = key
        text = source_line(cache, path, number)
        rule = next((item for item in exclusions
                     if fnmatch.fnmatch(path, item["files"]) and item["text"] in text
                     and item["kind"] in (kind, arm, "all")), None)
        if rule:
            rule["hits"] += 1
        else:
            counted[key] = count
    for rule in exclusions:
        if rule["hits"] == 0:
            failures.append(f"exclusion {rule['where']} matches no coverage point")

    # Tally the units
    tally = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for key, count in sorted(counted.items()):
        path, number, _, kind, arm = key
        slot = 0 if kind == "line" else 2
        for name in (path.split(os.sep)[1], "total"):
            tally[name][slot + 1] += 1
            tally[name][slot] += count > 0
        if count == 0:
            missed.append(f"{path}:{number} {kind} {arm}")
    with open(os.path.join(args.out, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")

    # Print the code coverage table
    print(f"{'unit':<14} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for name in units + ["total"]:
        line_hit, line_total, branch_hit, branch_total = tally[name]
        line_share = percent(line_hit, line_total)
        branch_share = percent(branch_hit, branch_total)
        branch_text = f"{branch_share:6.1f}" if branch_total else "  none"
        print(f"{name:<14} {line_hit:>7}/{line_total:<7} {line_share:6.1f} "
              f"{branch_hit:>7}/{branch_total:<7} {branch_text}")
        if line_total == 0:
            failures.append(f"unit {name} has no line points in the data")
            continue
        if line_share < LINE_TARGET:
            failures.append(f"unit {name}: line coverage {line_share:.1f} % is below {LINE_TARGET:.0f} %")
        # A unit without an if or a conditional operator has no branch points
        if branch_total == 0 and name == "total":
            failures.append("no branch points in the data")
        elif branch_total and branch_share < BRANCH_TARGET:
            failures.append(f"unit {name}: branch coverage {branch_share:.1f} % is below {BRANCH_TARGET:.0f} %")
    log(f"{len(missed)} points not hit are listed in {os.path.join(args.out, 'missed.txt')}")

    # Count the covergroup bins
    declared = declared_covergroups(args.testbench)
    print(f"{'covergroup':<20} {'bins':>9} {'hit':>5}")
    for (path, name), _ in sorted(declared.items()):
        bins = {key[2]: count for key, count in groups.items() if key[:2] == (path, name)}
        hit = sum(count > 0 for count in bins.values())
        print(f"{name:<20} {len(bins):>9} {hit:>5}")
        if not bins:
            failures.append(f"covergroup {name} ({path}) has no bins in the data")
        for bin_name, count in sorted(bins.items()):
            rule = next((item for item in bin_rules if fnmatch.fnmatch(path, item["files"])
                         and item["text"] == f"{name}.{bin_name}"), None)
            if rule:
                rule["hits"] += 1
                print(f"coverage: bin {name}.{bin_name} excluded ({rule['reason']})"
                      f"{', but it has samples' if count else ''}")
            elif count == 0:
                failures.append(f"bin {name}.{bin_name} ({path}) has no sample")
    for rule in bin_rules:
        if rule["hits"] == 0:
            failures.append(f"exclusion {rule['where']} matches no covergroup bin")
    for path, name, bin_name in sorted(groups):
        if (path, name) not in declared:
            failures.append(f"bin {name}.{bin_name} ({path}) belongs to no covergroup declared under {args.testbench}")

    for failure in failures:
        print(f"coverage: {failure}")
    print(f"TEST coverage {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError) as error:
        print(f"coverage: {error}")
        print("TEST coverage FAIL")
        sys.exit(1)
