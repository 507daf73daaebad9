#!/usr/bin/env python3
"""Prove surviving deliberate test bugs equivalent with eqy, each on a copy of the RTL."""

import argparse
import os
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, "scripts")
import mutant_run  # noqa: E402

CONFIG_DIR = "dv/mutants/eqy"


def find_row(ident):
    for row in mutant_run.load_rows():
        if row[0] == ident:
            return row
    return None


def prepare(ident, row, root):
    # Copy the product as gold, and gold as gate, so that edits to the tree
    # during a long proof reach neither side
    work = os.path.join(root, ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gold = os.path.join(work, "gold")
    shutil.copytree("rtl", os.path.join(gold, "rtl"))
    shutil.copytree(CONFIG_DIR, os.path.join(gold, CONFIG_DIR))
    shutil.copytree(os.path.join(gold, "rtl"), os.path.join(work, "gate", "rtl"))

    # Give each side the shared file list, read relative to its own tree
    for side in ("gold", "gate"):
        shutil.copy2("rtl/common.f", os.path.join(work, side, "common.f"))

    # Apply the fault to the gate copy only
    number, problem = mutant_run.apply_fault(os.path.join(work, "gate"), row)
    if problem:
        return None, None, problem
    return work, number, None


def prove(config, work, jobs, limit, resume):
    # Continue a proof that ran out of time from the partitions it has left
    mode = "-c" if resume else "-f"
    command = ["eqy", mode, "-j", str(jobs), "-d", "proof", os.path.abspath(config)]
    try:
        process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True)
    except FileNotFoundError:
        return None, "eqy is not installed"
    try:
        output, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        # Stop the solvers that eqy started as well
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, f"no answer within {limit} s, which is not a proof"
    with open(os.path.join(work, "eqy.log"), "a" if resume else "w") as handle:
        handle.write(output)
    return process.returncode, output


def run_one(name, ident, config, root, jobs, limit, resume, expect_equivalent):
    row = find_row(ident)
    if row is None:
        return f"row {ident} is not in the table or its unit is not enabled", False
    if not os.path.isfile(config):
        return f"{config} is missing", False
    work = os.path.join(root, name)
    # A control always starts afresh, because its cached result prints no refutation
    if resume and expect_equivalent and os.path.isdir(os.path.join(work, "proof")):
        print(f"eqy: {name} continuing the proof in {work}", flush=True)
    else:
        resume = False
        work, number, problem = prepare(name, row, root)
        if problem:
            return problem, False
        print(f"eqy: {name} proving {row[3]}:{number} against the product", flush=True)
    status, output = prove(config, work, jobs, limit, resume)
    if status is None:
        return output, False
    proved = status == 0 and "Successfully proved designs equivalent" in output \
        and "DONE (PASS" in output
    refuted = "partitions not equivalent" in output and "DONE (FAIL" in output
    if expect_equivalent:
        if proved:
            return "proved equivalent", True
        return f"not proved, see {work}/eqy.log", False
    if refuted:
        return "eqy found the control fault", True
    return f"eqy did not refute the control fault, see {work}/eqy.log", False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--time-limit", type=int, default=1800,
                        help="wall-clock seconds for each proof")
    parser.add_argument("--control", action="append", default=[],
                        help="FAULT:CONFIG, a row that eqy must refute with another row's config")
    parser.add_argument("--controls-only", action="store_true")
    parser.add_argument("--resume", action="store_true",
                        help="continue each proof in its existing work folder")
    args = parser.parse_args()

    root = os.path.join(args.build, "mutants-eqy")
    os.makedirs(root, exist_ok=True)
    ids = args.ids or sorted(name[:-4] for name in os.listdir(CONFIG_DIR) if name.endswith(".eqy"))
    if args.controls_only:
        ids = []
    runs = [(f"eqy_{ident}", ident, os.path.join(CONFIG_DIR, f"{ident}.eqy"), True)
            for ident in ids]
    for control in args.control:
        fault, config = control.split(":")
        runs.append((f"eqy_control_{fault}", fault, os.path.join(CONFIG_DIR, f"{config}.eqy"),
                     False))
    if not runs:
        print("TEST eqy_configs FAIL")
        return 1

    failures = 0
    for name, ident, config, expect_equivalent in runs:
        reason, passed = run_one(name, ident, config, root, args.jobs, args.time_limit,
                                 args.resume, expect_equivalent)
        print(f"eqy: {name} {reason}", flush=True)
        print(f"TEST {name} {'PASS' if passed else 'FAIL'}", flush=True)
        failures += not passed
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
