#!/usr/bin/env python3
"""Run the deliberate test bugs of dv/mutants, each on a copy of the tree."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/table.tsv"
HAND = "dv/mutants/hand.tsv"
CASES = "dv/mutants/cases.tsv"
UNITS = "dv/mutants/units.txt"
KNOWN = "dv/known_failures.txt"
ROOT = "build/mutants"
TIME_LIMIT = 1800
OUTCOMES = {
    "killed": "killed",
    "survived": "survived",
    "unplaced": "cannot be placed",
    "undecided": "not decided (build error, time-out or runner error)",
}


def read_tsv(path):
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            yield line.rstrip("\n").split("\t")


def load_rows(path=TABLE, units=True):
    enabled = set()
    with open(UNITS) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                enabled.add(line)
    rows = []
    for fields in read_tsv(path):
        ident, unit, kind, file, place, old, new, test = fields
        if not units or unit in enabled:
            rows.append((ident, unit, kind, file, place, old, new, test))
    return rows


def load_cases():
    """Row to named case: the make target and the variables that pick the case."""
    cases = {}
    if os.path.isfile(CASES):
        for fields in read_tsv(CASES):
            ident, target = fields[0], fields[1]
            arguments = fields[2].split() if len(fields) > 2 and fields[2] != "-" else []
            cases[ident] = (target, arguments)
    return cases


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


def find_line(lines, place, old):
    """Return the line number of the fault, or None with the reason.

    The place is a line number, or a line number and the occurrence of the
    text in the file (such as 599@4) for text that stands more than once.
    """
    number, _, occurrence = place.partition("@")
    number = int(number)
    if number <= len(lines) and lines[number - 1].strip() == old:
        return number, None
    places = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
    if occurrence:
        if int(occurrence) <= len(places):
            return places[int(occurrence) - 1], None
        return None, f"occurrence {occurrence} of the text not found ({len(places)} in the file)"
    if len(places) != 1:
        return None, f"line {number} is gone ('{old}' found {len(places)} times)"
    return places[0], None


def apply_fault(root, row):
    ident, file, place, old, new = row[0], row[3], row[4], row[5], row[6]
    source = os.path.join(root, file)
    with open(source) as handle:
        lines = handle.readlines()
    number, problem = find_line(lines, place, old)
    if problem:
        return None, f"{file}: {problem}"
    if str(number) != place.partition("@")[0]:
        print(f"mutants: {ident} line moved from {place} to {number}", flush=True)
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new + "\n"
    with open(source, "w") as handle:
        handle.writelines(lines)
    return number, None


def run_make(target, ident, arguments, log_name):
    # Put the case's variables last, so that they can override the defaults
    # Build the copies without coverage, which only slows them
    command = ["make", "--no-print-directory", arguments[0], "BUILD=build", "JOBS=1",
               "COV_VFLAGS=", *arguments[1:]]
    try:
        result = subprocess.run(command, cwd=target, capture_output=True, text=True,
                                timeout=TIME_LIMIT)
        output = result.stdout + result.stderr
        status = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        status = None
    with open(os.path.join(ROOT, log_name), "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    return status, output


def judge(status, output, known):
    """Return (killed, reason), or (None, reason) when the run decides nothing."""
    if status is None:
        return None, f"wall-clock limit of {TIME_LIMIT} s, which is not a kill"
    lines = output.splitlines()
    if any("hit the wall-clock limit" in line for line in lines):
        return None, "a top-level test hit its wall-clock limit, which is not a kill"
    failed_tests = [line.split()[1] for line in lines
                    if line.startswith("TEST ") and len(line.split()) > 2
                    and line.split()[2] == "FAIL" and line.split()[1] not in known]
    if failed_tests:
        return True, f"killed by {failed_tests[0]}"
    stops = [line for line in lines
             if "Assertion failed" in line or "Verilog $stop" in line or "Verilog $fatal" in line]
    if stops:
        return True, f"killed at run time: {stops[0].strip()[:120]}"
    if "%Error" in output and not any(line.startswith("TEST ") for line in lines):
        return None, "does not build, which is not a kill"
    if status != 0:
        return None, f"failed without a FAIL line (exit {status})"
    return False, "survived"


def run_row(row, cases, known):
    """Run one row on its own copy, keep its logs beside the copies and delete the copy."""
    ident = row[0]
    target = os.path.join(ROOT, ident)
    start = time.monotonic()
    try:
        outcome, reason = apply_and_run(row, target, cases, known)
    except Exception as error:  # a runner error is a failure, never a kill
        outcome, reason = "undecided", f"runner error, which is not a kill: {error}"
    finally:
        # The copy's build takes hundreds of megabytes; only the logs are kept
        shutil.rmtree(target, ignore_errors=True)
    return ident, outcome, f"{reason} ({time.monotonic() - start:.0f} s)"


def apply_and_run(row, target, cases, known):
    ident, suite = row[0], row[7]
    shutil.rmtree(target, ignore_errors=True)
    copy_tree(target)

    # Apply the fault to the copy only
    _, problem = apply_fault(target, row)
    if problem:
        return "unplaced", f"cannot be placed, {problem}"

    # Run the named case first, then the whole suite if it does not catch the fault
    if ident in cases:
        case_target, arguments = cases[ident]
        status, output = run_make(target, ident, [case_target, *arguments], f"{ident}.log")
        killed, reason = judge(status, output, known)
        case_name = " ".join([case_target, *arguments])
        if killed:
            return "killed", f"{reason} in {case_name}"
        # A hand-placed row's case is its whole test already
        if case_target == suite and not any(item.startswith("CASE=") for item in arguments):
            return "survived" if killed is False else "undecided", f"{reason} in {case_name}"
        print(f"mutants: {ident} {reason} in its named case ({case_name}), "
              f"running the whole of {suite}", flush=True)
    else:
        print(f"mutants: {ident} has no named case, running the whole of {suite}", flush=True)
    status, output = run_make(target, ident, [suite], f"{ident}.suite.log")
    killed, reason = judge(status, output, known)
    if killed:
        return "killed", f"{reason} in the whole of {suite}"
    return "survived" if killed is False else "undecided", f"{reason} in the whole of {suite}"


def report(name, prefix, results, known):
    """Print one count line for a set of rows, and return how many are open."""
    counts = {outcome: 0 for outcome in OUTCOMES}
    unlisted = 0
    for ident, outcome, _ in results:
        counts[outcome] += 1
        unlisted += outcome != "killed" and f"{prefix}_{ident}" not in known
    print(f"mutants: {name}: {len(results)} rows, " +
          ", ".join(f"{counts[outcome]} {text}" for outcome, text in OUTCOMES.items()) +
          f"; {unlisted} of those not killed are missing from {KNOWN}", flush=True)
    return unlisted


def check_product(cases, known, jobs):
    """Run every named case on an unchanged copy, where each must pass."""
    targets = {}
    for ident, (target, arguments) in sorted(cases.items()):
        targets.setdefault(target, {}).setdefault(" ".join(arguments), []).append(ident)

    def run_target(target):
        copy = os.path.join(ROOT, f"product_{target}")
        shutil.rmtree(copy, ignore_errors=True)
        copy_tree(copy)
        results = []
        try:
            for arguments, idents in targets[target].items():
                status, output = run_make(copy, target, [target, *arguments.split()],
                                          f"product_{target}_{len(results)}.log")
                failed, reason = judge(status, output, known)
                passed = failed is False
                results.append((f"{target} {arguments}".strip(), idents, passed, reason))
        finally:
            shutil.rmtree(copy, ignore_errors=True)
        return results

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for results in pool.map(run_target, sorted(targets)):
            for case, idents, passed, reason in results:
                name = case.replace(" ", "_").replace("=", "_")
                verdict = "passes" if passed else f"does not pass ({reason})"
                print(f"mutants: product {case} for {' '.join(idents)} {verdict}", flush=True)
                print(f"TEST mutants_product_{name} {'PASS' if passed else 'FAIL'}", flush=True)
                failures += not passed
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("jobs", nargs="?", type=int, default=2)
    parser.add_argument("--rows", nargs="*", help="run only these rows")
    parser.add_argument("--product", action="store_true",
                        help="run the named cases on the unchanged tree instead")
    args = parser.parse_args()
    if args.product:
        os.makedirs(ROOT, exist_ok=True)
        return check_product(load_cases(), load_known(), args.jobs)

    drawn = load_rows()
    hand = load_rows(HAND, units=False) if os.path.isfile(HAND) else []
    if args.rows:
        drawn = [row for row in drawn if row[0] in args.rows]
        hand = [row for row in hand if row[0] in args.rows]
    cases = load_cases()
    known = load_known()
    os.makedirs(ROOT, exist_ok=True)
    print(f"mutants: {len(drawn)} drawn and {len(hand)} hand-placed deliberate test bugs, "
          f"{args.jobs} at a time", flush=True)
    if not drawn and not args.rows:
        print("TEST mutants_enabled FAIL")
        return 1
    if not os.path.isfile(HAND) and not args.rows:
        print(f"mutants: {HAND} is missing")
        print("TEST mutants_hand FAIL")
        return 1

    # Start the slow rows first so that the run ends sooner
    order = sorted(drawn + hand, key=lambda row: row[7] not in ("test-ring-unit",)
                   and not row[7].startswith("tb-run-"))
    results = {}
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, cases, known) for row in order]
        for future in concurrent.futures.as_completed(futures):
            ident, outcome, reason = future.result()
            results[ident] = (ident, outcome, reason)
            prefix = "hand" if ident in {row[0] for row in hand} else "mutant"
            print(f"mutants: {ident} {reason}", flush=True)
            print(f"TEST {prefix}_{ident} {'PASS' if outcome == 'killed' else 'FAIL'}", flush=True)

    open_drawn = report("drawn", "mutant", [results[row[0]] for row in drawn], known)
    open_hand = report("hand-placed", "hand", [results[row[0]] for row in hand], known)
    print(f"mutants: finished after {time.monotonic() - start:.0f} s", flush=True)
    # Pass only when every row not killed is listed with its reason
    return 1 if open_drawn or open_hand else 0


if __name__ == "__main__":
    sys.exit(main())
