#!/usr/bin/env python3
"""Prove surviving deliberate test bugs equivalent with eqy, each on a copy of the RTL."""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, "scripts")
import mutant_run  # noqa: E402

CONFIG_DIR = "dv/mutants/eqy"


def config_of(ident):
    """The yosys equivalence form of a proof if it has one, else its eqy form."""
    equiv = os.path.join(CONFIG_DIR, f"{ident}.equiv")
    return equiv if os.path.isfile(equiv) else os.path.join(CONFIG_DIR, f"{ident}.eqy")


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

    # Give each side the shared file list and the view modules, read relative to its own tree
    shutil.copytree(CONFIG_DIR, os.path.join(work, "gate", CONFIG_DIR))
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


def read_settings(config):
    """Keys of a proof configuration, each with the words that follow it."""
    settings = {"files": [], "blackbox": [], "options": [], "top": [], "nomatch": [],
                "control": []}
    with open(config) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if fields:
                settings[fields[0]] += fields[1:]
    return settings


def side_script(settings, prefix):
    """Yosys commands that read one side and reduce it to a flat netlist."""
    top = settings["top"][0]
    # The view modules of the proofs are read from gold on both sides
    files = " ".join(f"gold/{name}" if name.startswith("dv/") and prefix else f"{prefix}{name}"
                     for name in settings["files"])
    blackbox = " ".join(f"--blackboxed-module {name}" for name in settings["blackbox"])
    script = [
        f"read_slang -D SYNTHESIS --unroll-limit=100000 -F {prefix}common.f {files} "
        f"--top {top} {' '.join(settings['options'])} {blackbox}",
        f"prep -top {top}",
        "flatten",
    ]
    # Turn each RAM wrapper into ports, so that both sides share its outputs
    script += [f"expose -evert t:{name}" for name in settings["blackbox"]]
    # Map register arrays to flops, because the SAT models take no memories
    script += ["memory_map", "opt -full"]
    return script


def same_netlist(config, work, limit):
    """Reduce each side to a netlist in its own folder, and tell whether the two are the same.

    Both sides run the same commands on files at the same relative paths, so a
    fault that synthesis removes leaves the written netlists identical, which
    proves the sides equivalent without a solver.
    """
    settings = read_settings(config)
    processes = {}
    for side in ("gold", "gate"):
        script = side_script(settings, "") + ["opt_clean -purge", "autoname", "write_verilog -noattr netlist.v"]
        with open(os.path.join(work, side, "netlist.ys"), "w") as handle:
            handle.write("\n".join(script) + "\n")
        processes[side] = subprocess.Popen(["yosys", "-q", "-l", "netlist.log", "netlist.ys"],
                                           cwd=os.path.join(work, side), stdout=subprocess.DEVNULL,
                                           stderr=subprocess.STDOUT, start_new_session=True)
    deadline = time.monotonic() + limit
    try:
        for process in processes.values():
            process.wait(timeout=max(1, deadline - time.monotonic()))
    except subprocess.TimeoutExpired:
        for process in processes.values():
            if process.poll() is None:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
        return None
    if any(process.returncode != 0 for process in processes.values()):
        return None
    netlists = []
    for side in ("gold", "gate"):
        with open(os.path.join(work, side, "netlist.v")) as handle:
            netlists.append(handle.read())
    return netlists[0] == netlists[1]


def equiv_script(config):
    """Yosys script that proves gold and gate equivalent by register correspondence."""
    settings = read_settings(config)
    top = settings["top"][0]
    script = []
    for side in ("gold", "gate"):
        script += side_script(settings, f"{side}/")
        script += [f"rename {top} {side}", f"design -stash {side}"]
    script += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "equiv_make -blacklist nomatch.txt gold gate equiv" if settings["nomatch"]
        else "equiv_make gold gate equiv",
        "hierarchy -top equiv",
        # Model the asynchronous resets only after the registers are paired by name
        "async2sync",
        "equiv_struct",
        "equiv_simple -seq 2",
        "equiv_induct -seq 2",
        "equiv_status -assert",
    ]
    return "\n".join(script) + "\n", settings["nomatch"]


def prove_equiv(config, work, limit):
    script, nomatch = equiv_script(config)
    with open(os.path.join(work, "equiv.ys"), "w") as handle:
        handle.write(script)
    with open(os.path.join(work, "nomatch.txt"), "w") as handle:
        handle.write("".join(f"{name}\n" for name in nomatch))
    command = ["yosys", "-q", "-l", "equiv.log", "equiv.ys"]
    try:
        process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True)
    except FileNotFoundError:
        return None, "yosys is not installed"
    try:
        process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, f"no answer within {limit} s, which is not a proof"
    with open(os.path.join(work, "equiv.log")) as handle:
        output = handle.read()
    return process.returncode, output


def induct_script(config, control):
    """Yosys script that proves the assertions of a checker on the product by induction."""
    settings = read_settings(config)
    files = [name for name in settings["files"]]
    if control:
        # Swap the checker for the control, the last file of the list
        files[-1] = settings["control"][0]
    top = settings["top"][0]
    sources = " ".join(f"gold/{name}" for name in files)
    blackbox = " ".join(f"--blackboxed-module {name}" for name in settings["blackbox"])
    script = [
        f"read_slang -D SYNTHESIS --unroll-limit=100000 -F gold/common.f {sources} --top {top} "
        f"{' '.join(settings['options'])} {blackbox}",
        f"prep -top {top}",
        "flatten",
    ]
    script += [f"expose -evert t:{name}" for name in settings["blackbox"]]
    script += [
        "memory_map",
        "opt -full",
        "async2sync",
        "select -assert-min 1 t:$assert",
        "sat -tempinduct -prove-asserts -set-init-zero -maxsteps 4 -verify",
    ]
    return "\n".join(script) + "\n"


def run_induct(name, config, root, limit, control):
    """Prove a checker on an unchanged copy; a control checker must fail instead."""
    work = os.path.join(root, name)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "gold", "rtl"))
    shutil.copytree(CONFIG_DIR, os.path.join(work, "gold", CONFIG_DIR))
    shutil.copy2("rtl/common.f", os.path.join(work, "gold", "common.f"))
    with open(os.path.join(work, "induct.ys"), "w") as handle:
        handle.write(induct_script(config, control))
    start = time.monotonic()
    command = ["yosys", "-q", "-l", "induct.log", "induct.ys"]
    try:
        process = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=limit)
    except FileNotFoundError:
        return "yosys is not installed", False
    except subprocess.TimeoutExpired:
        return f"no answer within {limit} s, which is not a proof", False
    with open(os.path.join(work, "induct.log")) as handle:
        output = handle.read()
    seconds = f"{time.monotonic() - start:.0f} s"
    proved = process.returncode == 0 and "Induction step proven: SUCCESS!" in output
    failed = process.returncode != 0 and "proof failed" in output
    if control:
        if failed:
            return f"the control checker failed as it must, in {seconds}", True
        return f"the control checker was not refuted, see {work}/induct.log", False
    if proved:
        return f"proved by induction in {seconds}", True
    return f"not proved, see {work}/induct.log", False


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
    start = time.monotonic()
    if config.endswith(".equiv"):
        # Try the same netlist first, and the solver only when the netlists differ
        same = None if resume else same_netlist(config, work, limit)
        seconds = f"{time.monotonic() - start:.0f} s"
        if same is None and not resume:
            return f"a side did not synthesize within {limit} s, see {work}/*/netlist.log", False
        if same and expect_equivalent:
            return f"proved equivalent in {seconds}, the netlists are the same", True
        if same:
            return f"the control fault left the netlist unchanged in {seconds}", False
        print(f"eqy: {name} netlists differ after {seconds}, running the solver", flush=True)
        status, output = prove_equiv(config, work, max(1, limit - (time.monotonic() - start)))
        reached = "Executing EQUIV_STATUS pass" in output
        proved = status == 0 and reached and "Equivalence successfully proven!" in output
        refuted = status != 0 and reached and "unproven $equiv cells" in output
        log = "equiv.log"
    else:
        status, output = prove(config, work, jobs, limit, resume)
        proved = status == 0 and "Successfully proved designs equivalent" in output \
            and "DONE (PASS" in output
        refuted = "partitions not equivalent" in output and "DONE (FAIL" in output
        log = "eqy.log"
    seconds = f"{time.monotonic() - start:.0f} s"
    if status is None:
        return output, False
    if expect_equivalent:
        if proved:
            return f"proved equivalent in {seconds}", True
        return f"not proved, see {work}/{log}", False
    if refuted:
        return f"the control fault was found in {seconds}", True
    return f"the control fault was not refuted, see {work}/{log}", False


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
    parser.add_argument("--parallel", type=int, default=1, help="proofs run at once")
    parser.add_argument("--resume", action="store_true",
                        help="continue each proof in its existing work folder")
    args = parser.parse_args()

    root = os.path.join(args.build, "mutants-eqy")
    os.makedirs(root, exist_ok=True)
    ids = args.ids or sorted({name.split(".")[0] for name in os.listdir(CONFIG_DIR)
                              if name.endswith((".eqy", ".equiv"))})
    if args.controls_only:
        ids = []
    runs = [(f"eqy_{ident}", ident, config_of(ident), True)
            for ident in ids]

    # Add the assertion proofs of rows whose bug reaches only an assertion
    for ident in ids:
        induct = os.path.join(CONFIG_DIR, f"{ident}.induct")
        if os.path.isfile(induct):
            runs.append((f"eqy_{ident}_assertion", ident, induct, True))
            runs.append((f"eqy_control_{ident}_assertion", ident, induct, False))
    for control in args.control:
        fault, config = control.split(":")
        runs.append((f"eqy_control_{fault}", fault, config_of(config),
                     False))
    if not runs:
        print("TEST eqy_configs FAIL")
        return 1

    # Run several proofs side by side, each with its own work folder
    def run(entry):
        name, ident, config, expect_equivalent = entry
        print(f"eqy: {name} starting with {os.path.basename(config)}", flush=True)
        if config.endswith(".induct"):
            return name, run_induct(name, config, root, args.time_limit, not expect_equivalent)
        return name, run_one(name, ident, config, root, args.jobs, args.time_limit,
                             args.resume, expect_equivalent)

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        for name, (reason, passed) in pool.map(run, runs):
            print(f"eqy: {name} {reason}", flush=True)
            print(f"TEST {name} {'PASS' if passed else 'FAIL'}", flush=True)
            failures += not passed
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
