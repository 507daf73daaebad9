#!/usr/bin/env python3
"""Run the deliberate test bugs of dv/mutants/table.tsv, each on a copy of the tree."""

import concurrent.futures
import os
import shutil
import subprocess
import sys

TABLE = "dv/mutants/table.tsv"
UNITS = "dv/mutants/units.txt"
KNOWN = "dv/known_failures.txt"
ROOT = "build/mutants"
TIME_LIMIT = 1800


def load_rows():
    enabled = set()
    with open(UNITS) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                enabled.add(line)
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            ident, unit, kind, path, number, old, new, test = line.rstrip("\n").split("\t")
            if unit in enabled:
                rows.append((ident, unit, kind, path, int(number), old, new, test))
    return rows


def load_known():
    """Names of tests that fail on the unchanged tree; their failure is no kill."""
    names = set()
    with open(KNOWN) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                names.add(line.split()[0])
    return names


def copy_tree(target):
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], check=True,
                           capture_output=True, text=True).stdout.split()
    for name in files:
        if name.startswith("build/") or not os.path.isfile(name):
            continue
        destination = os.path.join(target, name)
        os.makedirs(os.path.dirname(destination), exist_ok=True)
        shutil.copy2(name, destination)


def run_row(row):
    """Run one row on its own copy, keep its log beside the copies and delete the copy."""
    ident = row[0]
    target = os.path.join(ROOT, ident)
    try:
        return apply_and_run(row, target)
    except Exception as error:  # a runner error is a failure, never a kill
        return ident, "FAIL", f"runner error, which is not a kill: {error}"
    finally:
        # The copy's build takes hundreds of megabytes; only the log is kept
        shutil.rmtree(target, ignore_errors=True)


def apply_and_run(row, target):
    ident, unit, kind, path, number, old, new, test = row
    shutil.rmtree(target, ignore_errors=True)
    copy_tree(target)

    # Apply the fault to the copy only
    source = os.path.join(target, path)
    with open(source) as handle:
        lines = handle.readlines()
    # Follow the line if edits above it moved it, as long as it is unique
    if number > len(lines) or lines[number - 1].strip() != old:
        places = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
        if len(places) != 1:
            return ident, "FAIL", f"line {path}:{number} is gone ('{old}' found {len(places)} times)"
        print(f"mutants: {ident} line moved from {number} to {places[0]}", flush=True)
        number = places[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new + "\n"
    with open(source, "w") as handle:
        handle.writelines(lines)

    try:
        result = subprocess.run(["make", test, "BUILD=build", "JOBS=1"], cwd=target,
                                capture_output=True, text=True, timeout=TIME_LIMIT)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return ident, "FAIL", f"wall-clock limit of {TIME_LIMIT} s, which is not a kill"
    with open(os.path.join(ROOT, f"{ident}.log"), "w") as handle:
        handle.write(output)
    known = load_known()
    failed_tests = [line for line in output.splitlines()
                    if line.startswith("TEST ") and len(line.split()) > 2
                    and line.split()[2] == "FAIL" and line.split()[1] not in known]
    if failed_tests:
        return ident, "PASS", f"killed by {failed_tests[0].split()[1]}"
    stops = [line for line in output.splitlines()
             if "Assertion failed" in line or "Verilog $stop" in line or "Verilog $fatal" in line]
    if stops:
        return ident, "PASS", f"killed at run time: {stops[0].strip()[:120]}"
    if "%Error" in output and not any(line.startswith("TEST ") for line in output.splitlines()):
        return ident, "FAIL", "does not build, which is not a kill"
    if result.returncode != 0:
        return ident, "FAIL", f"{test} failed without a FAIL line (exit {result.returncode})"
    return ident, "FAIL", f"survived {test}"


def main():
    rows = load_rows()
    jobs = int(sys.argv[1]) if len(sys.argv) > 1 else 2
    print(f"mutants: {len(rows)} deliberate test bugs to run, {jobs} at a time", flush=True)
    if not rows:
        print("TEST mutants_enabled FAIL")
        return 1
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for ident, verdict, reason in pool.map(run_row, rows):
            print(f"mutants: {ident} {reason}", flush=True)
            print(f"TEST mutant_{ident} {verdict}", flush=True)
            failures += verdict == "FAIL"
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
