#!/usr/bin/env python3
"""Apply each deliberate test bug of dv/formal/faults.tsv to a copy and check that its proof fails.

Each row names a depth, and the proof's harness is run there as a bounded
check from reset of that depth, so that a kill is always a real trace and
never a failed induction step. A proof with more than one row names the others
as proof:label. Arguments pick rows by that name or by proof.
"""

import os
import shutil
import subprocess
import sys

TABLE = "dv/formal/faults.tsv"
ROOT = "build/formal/faults"
TIME_LIMIT = 600


def load_rows(wanted):
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            name, depth, path, old, new = line.rstrip("\n").split("\t")
            if not wanted or name in wanted or name.split(":")[0] in wanted:
                rows.append((name, int(depth), path, old, new))
    return rows


def run_row(name, depth, path, old, new):
    proof = name.split(":")[0]
    tree = os.path.join(ROOT, name.replace(":", "_"))
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for folder in ("rtl", "dv/formal"):
        shutil.copytree(folder, os.path.join(tree, folder))

    # Plant the bug, which must match exactly once
    target = os.path.join(tree, path)
    with open(target) as handle:
        text = handle.read()
    if text.count(old) != 1:
        return f"line matched {text.count(old)} times"
    with open(target, "w") as handle:
        handle.write(text.replace(old, new))

    # Turn the proof into a bounded check from reset
    script = os.path.join(tree, "dv/formal", f"{proof}.sby")
    with open(script) as handle:
        lines = handle.read().splitlines()
    # Keep the engine of a proof that is bounded already
    engine = "abc bmc3" if "abc bmc3" in lines else "smtbmc yices"
    bounded = []
    section = ""
    for line in lines:
        if line.startswith("["):
            section = line.strip()
            bounded.append(line)
            if section == "[options]":
                bounded += ["mode bmc", f"depth {depth}"]
            elif section == "[engines]":
                bounded.append(engine)
            continue
        if section == "[engines]" and line.strip():
            continue
        if section == "[options]" and line.split(" ")[0] in ("mode", "depth"):
            continue
        bounded.append(line)
    with open(script, "w") as handle:
        handle.write("\n".join(bounded) + "\n")

    # Run the check on the copy and expect a counterexample
    try:
        result = subprocess.run(["sby", "-f", "-d", "work", f"dv/formal/{proof}.sby"], cwd=tree,
                                capture_output=True, text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return "timed out"
    with open(os.path.join(ROOT, name.replace(":", "_") + ".log"), "w") as handle:
        handle.write(result.stdout)
    if "DONE (FAIL" in result.stdout:
        return None
    return "proof did not fail: " + result.stdout.strip().splitlines()[-1]


def main():
    os.makedirs(ROOT, exist_ok=True)
    status = 0
    rows = load_rows(sys.argv[1:])
    if not rows:
        print(f"fault: no row of {TABLE} matches {' '.join(sys.argv[1:])}")
        return 1
    for name, depth, path, old, new in rows:
        label = name.replace(":", "_")
        print(f"fault: {name} in {path}, bounded to {depth} steps", flush=True)
        problem = run_row(name, depth, path, old, new)
        if problem is None:
            print(f"TEST formal_fault_{label} PASS")
        else:
            print(f"fault: {name}: {problem}")
            print(f"TEST formal_fault_{label} FAIL")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
