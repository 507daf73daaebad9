#!/usr/bin/env python3
"""Run the deliberate test bugs of dv/mutants, each on a copy of the tree."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/table.tsv"
HAND = "dv/mutants/hand.tsv"
CASES = "dv/mutants/cases.tsv"
UNITS = "dv/mutants/units.txt"
KNOWN = "dv/known_failures.txt"
TOP_LIST = "dv/tests/cases/top_tests.txt"
ROOT = "build/mutants"
TIME_LIMIT = 1800

# Wall-clock time (seconds since the epoch) after which no row starts and
# running rows stop, so that a CI run ends inside its budget; 0 for none
DEADLINE = 0
PROCESSOR_TIME = []
WAITED = set()
OUTCOMES = {
    "killed": "killed",
    "survived": "survived",
    "unplaced": "cannot be placed",
    "undecided": "not decided (build error, crash, time-out or runner error)",
}

# Signs of a simulator that died without a check, which is never a kill
CRASH = re.compile(r"Segmentation fault|Bus error|Killed|terminate called|std::bad_alloc"
                   r"|exited with status (?!1\b)\d+|\] Error (?:13[2-9]|1[4-9]\d)\b")
CHECK = re.compile(r"Assertion failed|Verilog \$stop|Verilog \$fatal")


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


def top_build(target):
    """The top-level simulator that a tb-run target needs, or None for a unit target."""
    if not target.startswith("tb-run-"):
        return None
    name = target[len("tb-run-"):]
    for fields in read_tsv(TOP_LIST):
        words = fields[0].split()
        if words and words[0] == name:
            return words[1]
    return None


def build_key(target, arguments):
    """Rows with the same key build the same simulator, apart from their fault."""
    build = top_build(target)
    if build:
        return f"tb/{build}"
    return " ".join([target] + [item for item in arguments if not item.startswith("CASE=")])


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
    if not os.path.isfile(source):
        return None, f"{file} is gone"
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


def copy_environment():
    """Environment of a copy's make: its own job count, and the compiler cache of the tree.

    The make that started this script passes its job server in MAKEFLAGS,
    which would let every copy take all of its slots, so it is removed. The
    cache base is the tree, which holds every copy, so that a copy's C++ that
    the fault leaves unchanged is found in the cache (the Makefile sets the
    sloppiness that lets ccache cache Verilator's precompiled-header compiles).
    """
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    environment.setdefault("CCACHE_BASEDIR", os.getcwd())
    environment.setdefault("CCACHE_NOHASHDIR", "1")
    return environment


def compiled_files(stats_log):
    """Count the C++ files that a copy compiled and those it took from the cache."""
    compiled = total = 0
    if os.path.isfile(stats_log):
        with open(stats_log) as handle:
            for block in handle.read().split("\n# ")[0:]:
                results = block.split("\n")[1:]
                if "cache_miss" in results:
                    compiled += 1
                    total += 1
                elif "direct_cache_hit" in results or "preprocessed_cache_hit" in results:
                    total += 1
    return compiled, total


def processor_seconds(output):
    """User and system time of a copy's make, from the last line of the shell's times."""
    matches = re.findall(r"^(\d+)m([\d.]+)s (\d+)m([\d.]+)s$", output, re.MULTILINE)
    if not matches:
        return 0.0
    minutes_user, user, minutes_system, system = matches[-1]
    return 60 * (int(minutes_user) + int(minutes_system)) + float(user) + float(system)


def run_make(target, arguments, log_name, jobs):
    # Put the case's variables last, so that they can override the defaults.
    # Build unit copies without coverage, which only slows them, and top-level
    # copies with it, so that they compile the same C++ as make test and find
    # all but the changed files in the cache.
    coverage = [] if top_build(arguments[0]) else ["COV_VFLAGS="]
    command = ["make", "--no-print-directory", f"-j{jobs}", arguments[0], "BUILD=build",
               *coverage, *arguments[1:]]
    # Let the shell report the processor time of make and everything it ran
    shell = ["sh", "-c", '"$@"; status=$?; times; exit $status', "sh", *command]
    environment = copy_environment()
    stats_log = os.path.abspath(os.path.join(ROOT, log_name + ".ccache"))
    if os.path.isfile(stats_log):
        os.remove(stats_log)
    environment["CCACHE_STATSLOG"] = stats_log
    start = time.monotonic()
    try:
        result = subprocess.run(shell, cwd=target, capture_output=True, text=True,
                                timeout=row_limit(), env=environment)
        output = result.stdout + result.stderr
        status = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        status = None
    compiled, total = compiled_files(stats_log)
    cpu = processor_seconds(output)
    PROCESSOR_TIME.append(cpu)
    with open(os.path.join(ROOT, log_name), "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
        handle.write(f"mutants: compiled {compiled} of {total} C++ files, the rest from the cache\n")
    note = f"{compiled} of {total} C++ files compiled, {cpu:.0f} s of processor time"
    return status, output, time.monotonic() - start, note


def judge(status, output, known, target):
    """Return (killed, reason), or (None, reason) when the run decides nothing."""
    if status is None:
        return None, "wall-clock limit or the deadline of the run, which is not a kill"
    lines = output.splitlines()
    if any("hit the wall-clock limit" in line for line in lines):
        return None, "the test hit its wall-clock limit, which is not a kill"
    stops = [line for line in lines if CHECK.search(line)]
    if stops:
        return True, f"killed by an assertion: {stops[0].strip()[:120]}"
    if "%Error" in output and not any(line.startswith("TEST ") for line in lines):
        return None, "does not build, which is not a kill"
    crash = CRASH.search(output)
    failed = [line.split()[1] for line in lines
              if line.startswith("TEST ") and len(line.split()) > 2
              and line.split()[2] == "FAIL" and line.split()[1] not in known]
    if top_build(target):
        # A top-level test fails by a check only when the testbench printed its verdict
        name = target[len("tb-run-"):]
        if f"{name}: TEST {name} FAIL" in output and name in known:
            return None, f"{name} is listed in {KNOWN}, so its failure is no kill"
        if f"{name}: TEST {name} FAIL" in output:
            return True, f"killed by {name}"
        if failed:
            return None, f"{name} failed without the testbench's verdict, which is not a kill"
    if failed and crash:
        return None, f"{failed[0]} failed in a crash ({crash.group(0)}), which is not a kill"
    if failed:
        return True, f"killed by {failed[0]}"
    if status != 0:
        return None, f"failed without a FAIL line (exit {status})"
    return False, "survived"


def row_limit():
    """Seconds a copy's make may take: the wall-clock limit, or less before the deadline."""
    if not DEADLINE:
        return TIME_LIMIT
    return max(1, min(TIME_LIMIT, DEADLINE - time.time()))


def run_row(row, cases, known, jobs):
    """Run one row on its own copy, keep its log beside the copies and delete the copy."""
    ident = row[0]
    target = os.path.join(ROOT, ident)
    start = time.monotonic()
    try:
        outcome, reason = apply_and_run(row, target, cases, known, jobs)
    except Exception as error:  # a runner error is a failure, never a kill
        outcome, reason = "undecided", f"runner error, which is not a kill: {error}"
    finally:
        # The copy's build takes hundreds of megabytes; only the log is kept
        shutil.rmtree(target, ignore_errors=True)
    return ident, outcome, f"{reason} ({time.monotonic() - start:.0f} s)"


def wait_for_tree_build(build):
    """Wait while make test in this tree is building the same top-level simulator.

    A copy that starts before that build ends compiles the whole harness
    itself, because the cache holds none of it yet. The wait ends when the
    simulator is newer than its verilated stamp, at the deadline of the run,
    or after TIME_LIMIT seconds, and it is made once for each simulator, so
    that a stamp left by a failed build delays one row only.
    """
    if build in WAITED:
        return
    WAITED.add(build)
    stamp = os.path.join("build", "tb", build, "verilated")
    simulator = os.path.join("build", "tb", build, "sim")
    start = time.time()
    while os.path.isfile(stamp) and not (
            os.path.isfile(simulator) and os.path.getmtime(simulator) >= os.path.getmtime(stamp)):
        if time.time() - start > TIME_LIMIT or (DEADLINE and time.time() > DEADLINE - 120):
            print(f"mutants: stopped waiting for {simulator} after {time.time() - start:.0f} s",
                  flush=True)
            return
        time.sleep(10)
    if time.time() - start > 10:
        print(f"mutants: waited {time.time() - start:.0f} s for {simulator}", flush=True)


def apply_and_run(row, target, cases, known, jobs):
    ident = row[0]
    if ident in cases and top_build(cases[ident][0]):
        wait_for_tree_build(top_build(cases[ident][0]))
    if DEADLINE and time.time() > DEADLINE - 60:
        return "undecided", "not started before the deadline of the run, which is not a kill"
    shutil.rmtree(target, ignore_errors=True)
    copy_tree(target)

    # Apply the fault to the copy only
    _, problem = apply_fault(target, row)
    if problem:
        return "unplaced", f"cannot be placed, {problem}"

    # Run the named case, and nothing else
    if ident not in cases:
        return "undecided", f"no named case in {CASES}"
    case_target, arguments = cases[ident]
    status, output, _, compiled = run_make(target, [case_target, *arguments], f"{ident}.log", jobs)
    killed, reason = judge(status, output, known, case_target)
    case_name = " ".join([case_target, *arguments]) + f", {compiled}"
    if killed:
        return "killed", f"{reason} in {case_name}"
    return "survived" if killed is False else "undecided", f"{reason} in {case_name}"


def schedule(items, key_of, priority_of, work, jobs, heavy=lambda item: False):
    """Run work on every item, jobs at a time, yielding each result as it ends.

    The first item of each key runs alone and the others of that key wait for
    it, so that the C++ they share is compiled once and then taken from the
    compiler cache. Heavy items (top-level builds) run one at a time, to keep
    the memory and cores of the machine for the others.
    """
    waiting = {}
    ready = []
    for item in sorted(items, key=priority_of):
        key = key_of(item)
        if key in waiting:
            waiting[key].append(item)
        else:
            waiting[key] = []
            ready.append(item)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        running = {}
        while ready or running:
            ready.sort(key=priority_of)
            busy = any(heavy(item) for item in running.values())
            for item in list(ready):
                if len(running) >= jobs:
                    break
                if heavy(item) and busy:
                    continue
                busy = busy or heavy(item)
                ready.remove(item)
                running[pool.submit(work, item)] = item
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item = running.pop(future)
                ready += waiting.pop(key_of(item), [])
                yield future.result()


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


def check_product(cases, known, jobs, top_jobs):
    """Run every named case on an unchanged copy, where each must pass."""
    runs = {}
    for ident, (target, arguments) in sorted(cases.items()):
        runs.setdefault((target, " ".join(arguments)), []).append(ident)

    def run_case(entry):
        (target, arguments), idents = entry
        name = f"{target} {arguments}".strip()
        copy = os.path.join(ROOT, "product_" + re.sub(r"[^A-Za-z0-9]+", "_", name))
        shutil.rmtree(copy, ignore_errors=True)
        copy_tree(copy)
        try:
            make_jobs = top_jobs if top_build(target) else 1
            log = os.path.basename(copy) + ".log"
            status, output, seconds, _ = run_make(copy, [target, *arguments.split()], log,
                                                  make_jobs)
            failed, reason = judge(status, output, known, target)
        finally:
            shutil.rmtree(copy, ignore_errors=True)
        return name, idents, failed is False, f"{reason} ({seconds:.0f} s)"

    def key_of(entry):
        return build_key(entry[0][0], entry[0][1].split())

    def priority_of(entry):
        return top_build(entry[0][0]) is None, key_of(entry)

    failures = 0
    def heavy(entry):
        return top_build(entry[0][0]) is not None

    for name, idents, passed, reason in schedule(runs.items(), key_of, priority_of, run_case,
                                                 jobs, heavy):
        verdict = f"passes {reason[len('survived '):]}" if passed else f"does not pass, {reason}"
        print(f"mutants: product {name} for {' '.join(idents)} {verdict}", flush=True)
        print(f"TEST mutants_product_{re.sub(r'[^A-Za-z0-9]+', '_', name)} "
              f"{'PASS' if passed else 'FAIL'}", flush=True)
        failures += not passed
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("jobs", nargs="?", type=int, default=2)
    parser.add_argument("--top-jobs", type=int, default=2,
                        help="make jobs of a copy that builds a top-level simulator")
    parser.add_argument("--rows", nargs="*", help="run only these rows")
    parser.add_argument("--deadline", type=int, default=0,
                        help="seconds since the epoch after which no row starts or runs on")
    parser.add_argument("--product", action="store_true",
                        help="run the named cases on the unchanged tree instead")
    args = parser.parse_args()
    global DEADLINE
    DEADLINE = args.deadline
    os.makedirs(ROOT, exist_ok=True)
    cases = load_cases()
    known = load_known()
    if args.product:
        if args.rows:
            cases = {ident: case for ident, case in cases.items() if ident in args.rows}
        return check_product(cases, known, args.jobs, args.top_jobs)

    drawn = load_rows()
    hand = load_rows(HAND, units=False) if os.path.isfile(HAND) else []
    if args.rows:
        drawn = [row for row in drawn if row[0] in args.rows]
        hand = [row for row in hand if row[0] in args.rows]
    print(f"mutants: {len(drawn)} drawn and {len(hand)} hand-placed deliberate test bugs, "
          f"{args.jobs} at a time", flush=True)
    if not drawn and not args.rows:
        print("TEST mutants_enabled FAIL")
        return 1
    if not os.path.isfile(HAND) and not args.rows:
        print(f"mutants: {HAND} is missing")
        print("TEST mutants_hand FAIL")
        return 1

    def key_of(row):
        target, arguments = cases.get(row[0], (row[7], []))
        return build_key(target, arguments)

    # Start the slow ring rows first, and the top-level rows last, when the
    # simulators of make test are in the cache
    def priority_of(row):
        target = cases.get(row[0], (row[7], []))[0]
        return (top_build(target) is not None, target != "test-ring-unit", row[0])

    def work(row):
        target = cases.get(row[0], (row[7], []))[0]
        return run_row(row, cases, known, args.top_jobs if top_build(target) else 1)

    hand_names = {row[0] for row in hand}
    results = {}
    start = time.monotonic()
    def heavy(row):
        return top_build(cases.get(row[0], (row[7], []))[0]) is not None

    for ident, outcome, reason in schedule(drawn + hand, key_of, priority_of, work, args.jobs,
                                           heavy):
        results[ident] = (ident, outcome, reason)
        prefix = "hand" if ident in hand_names else "mutant"
        print(f"mutants: {ident} {reason}", flush=True)
        print(f"TEST {prefix}_{ident} {'PASS' if outcome == 'killed' else 'FAIL'}", flush=True)

    open_drawn = report("drawn", "mutant", [results[row[0]] for row in drawn], known)
    open_hand = report("hand-placed", "hand", [results[row[0]] for row in hand], known)
    print(f"mutants: finished after {time.monotonic() - start:.0f} s, "
          f"{sum(PROCESSOR_TIME):.0f} s of processor time in the copies", flush=True)
    # Pass only when every row not killed is listed with its reason
    return 1 if open_drawn or open_hand else 0


if __name__ == "__main__":
    sys.exit(main())
