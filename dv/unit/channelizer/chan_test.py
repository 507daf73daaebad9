#!/usr/bin/env python3
"""Run one channelizer test case: write the stimulus, run the testbench, check the output."""

import argparse
import os
import subprocess
import sys

import numpy as np

import chan_model

START = (1 << 32) + 5 * 8192
PRE_START = 1500
LEAD = 160
TAIL = 400
ACCURACY_TARGET_DB = 20.0
GAUSS_SIGMA = 32.0
RECOMMENDED_SCHEDULE = 0x1555
READBACKS = 24
INJECT_BITS = (3, 20)

CASES = {
    "exact_n1024": dict(max_log2n=10, log2n=10, frames=14, kind="random", seed=11),
    "saturate_n1024": dict(max_log2n=10, log2n=10, frames=10, kind="loud", seed=12),
    "exact_n512_max1024": dict(max_log2n=10, log2n=9, frames=12, kind="random", seed=13),
    "exact_n256_max1024": dict(max_log2n=10, log2n=8, frames=12, kind="random", seed=14),
    "ecc_history_n1024": dict(max_log2n=10, log2n=10, frames=18, kind="random", seed=17, inject=8),
    "resize_n1024_n512": dict(max_log2n=10, log2n=10, frames=8, kind="random", seed=18,
                              resize=(9, 10)),
    "exact_n8192": dict(max_log2n=13, log2n=13, frames=9, kind="random", seed=15),
    "accuracy_n8192": dict(max_log2n=13, log2n=13, frames=10, kind="gauss", seed=16),
}


def windowed_sinc(points):
    """Prototype for N channels over eight taps, scaled to 18 bits."""
    length = chan_model.TAPS * points
    offset = np.arange(length) - (length - 1) / 2.0
    shape = np.sinc(offset / points) * np.hanning(length)
    shape *= chan_model.LIMIT / np.max(np.abs(shape))
    return np.round(shape).astype(np.int64)


def segments(case):
    """Start count, length and frame count of each run of one length."""
    points = 1 << case["log2n"]
    result = [(START, case["log2n"], case["frames"])]
    if "resize" in case:
        log2n, frames = case["resize"]
        result.append((START + case["frames"] * points, log2n, frames))
    return result


def make_stimulus(case, rng):
    points = 1 << case["log2n"]
    max_points = 1 << case["max_log2n"]
    first_count = START - PRE_START
    span = sum(frames << log2n for _, log2n, frames in segments(case))
    total = PRE_START + span + 2 * max_points + TAIL
    counts = first_count + np.arange(total)
    live = counts >= START

    if case["kind"] == "gauss":
        # Take 8-bit Gaussian samples, as the resampler scales them
        proto = np.zeros(chan_model.TAPS * max_points, dtype=np.int64)
        shape = windowed_sinc(points)
        stride = max_points // points
        for tap in range(chan_model.TAPS):
            proto[tap * max_points + np.arange(points) * stride] = shape[tap * points:(tap + 1) * points]
        raw = np.clip(np.round(GAUSS_SIGMA * rng.standard_normal((2, total))), -127, 127).astype(np.int64)
        re = raw[0] * 256
        im = raw[1] * 256
        flags = np.zeros(total, dtype=np.int64)
        schedule = RECOMMENDED_SCHEDULE
    else:
        # Take random coefficients and a level that changes every frame
        proto = rng.integers(-chan_model.LIMIT, chan_model.LIMIT + 1, chan_model.TAPS * max_points)
        levels = np.array([1 << 4, 1 << 7, 1 << 10, (1 << 15) - 1])
        if case["kind"] == "loud":
            levels = np.array([1 << 14, (1 << 15) - 1])
            schedule = 0
        else:
            schedule = int(rng.integers(0, 1 << 13) | rng.integers(0, 1 << 13))
        frame_of = (counts - first_count) // points
        level = rng.choice(levels, size=frame_of.max() + 1)[frame_of]
        re = np.round(rng.uniform(-1.0, 1.0, total) * level).astype(np.int64)
        im = np.round(rng.uniform(-1.0, 1.0, total) * level).astype(np.int64)

        # Flag many samples before the start and a few after it
        flags = np.where(live, 0, rng.integers(0, 4, total))
        live_frames = case["frames"]
        for bit, first_flagged in ((1, 3), (2, live_frames - 4)):
            frame = int(rng.integers(first_flagged, first_flagged + 2))
            flags[PRE_START + frame * points + int(rng.integers(0, points))] |= bit
        if "resize" in case:
            flags[PRE_START + span - 3 * points + int(rng.integers(0, points))] |= 1

    # Corrupt history writes in the middle quarter of one frame
    inject = (-1, -1)
    if "inject" in case:
        frame_start = START + case["inject"] * points
        inject = (frame_start + points // 4, frame_start + points // 2)

    # Change the length once the start has passed every unit
    resize = (-1, -1, -1)
    if "resize" in case:
        change = segments(case)[1]
        resize = (START + max_points, change[0], change[1])

    return {
        "resize": resize,
        "inject": inject,
        "max_log2n": case["max_log2n"],
        "log2n": case["log2n"],
        "scale": schedule,
        "start": START,
        "first_count": first_count,
        "proto": proto,
        "re": re,
        "im": im,
        "flags": flags,
        "readback": rng.integers(0, chan_model.TAPS * max_points, READBACKS),
    }


def write_stimulus(stim, folder):
    with open(os.path.join(folder, "cfg.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{stim['log2n']} {stim['scale']} {stim['start']} {stim['first_count']} "
                     f"{len(stim['re'])} {LEAD} {len(stim['readback'])} "
                     f"{stim['inject'][0]} {stim['inject'][1]} {INJECT_BITS[0]} {INJECT_BITS[1]} "
                     f"{stim['resize'][0]} {stim['resize'][1]} {stim['resize'][2]}\n")
    np.savetxt(os.path.join(folder, "proto.txt"), stim["proto"], fmt="%d")
    np.savetxt(os.path.join(folder, "samples.txt"),
               np.stack([stim["re"], stim["im"], stim["flags"]], axis=1), fmt="%d")
    np.savetxt(os.path.join(folder, "readback.txt"), stim["readback"], fmt="%d")


def parse_output(path):
    result = {"input_cycle": None, "bins": [], "overflow": [], "end": None, "readback": []}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            values = [int(field) for field in fields[1:]]
            if kind == "I":
                result["input_cycle"] = values[0]
            elif kind == "B":
                result["bins"].append(values)
            elif kind == "V":
                result["overflow"].append(values[0])
            elif kind == "R":
                result["readback"].append(values)
            elif kind == "E":
                result["end"] = values
            else:
                raise ValueError(f"unparsed line in {path}: {line.strip()}")
    return result


def slot_cycle(offset):
    return 7 * (offset // 4) + 2 * (offset % 4)


def check(stim, case, out, log):
    errors = []
    max_points = 1 << case["max_log2n"]

    if out["end"] is None:
        return ["testbench did not reach its end"], None
    pfb_events, fft_events = out["end"]
    injected = "inject" in case
    if fft_events or (pfb_events == 0) == injected:
        errors.append(f"RAM error events: pfb {pfb_events}, fft {fft_events}")
    log(f"check: {pfb_events} RAM error events in the polyphase front end")

    # Table read-back
    if len(out["readback"]) != len(stim["readback"]):
        errors.append(f"{len(out['readback'])} table reads answered of {len(stim['readback'])}")
    for index, rdata, ded in out["readback"]:
        want = int(stim["proto"][index])
        if rdata != want or ded:
            errors.append(f"table read {index}: got {rdata} ded {ded}, want {want}")

    # Group the bins by frame
    groups = []
    for cycle, frame_index, channel, flags, re, im in out["bins"]:
        if channel == 0:
            groups.append([])
        if not groups:
            errors.append("output starts in the middle of a frame")
            break
        groups[-1].append((cycle, frame_index, channel, flags, re, im))
    expected = chan_model.expected_frames(stim, segments(case))

    # Frames that read the corrupted history words, one to seven frames later
    if injected:
        for want in expected[case["inject"] + 1:case["inject"] + 8]:
            want["flags"] |= 16
            want["corrupt"] = True
    log(f"check: {len(groups)} frames out, {len(expected)} expected")
    names = ["refill", "fill", "delay", "overflow", "ecc"]
    seen = [sum(1 for want in expected if want["flags"] & (1 << bit)) for bit in range(len(names))]
    log("check: expected frames flagged " + ", ".join(f"{name} {count}" for name, count in zip(names, seen)))
    if len(groups) < len(expected):
        errors.append(f"only {len(groups)} frames came out, {len(expected)} expected")

    latencies = set()
    overflow_cycles = set(out["overflow"])
    for number, want in enumerate(expected):
        if number >= len(groups):
            break
        key = want["index"]
        group = np.array(groups[number], dtype=np.int64)
        frame = want["frame"]
        points = want["points"]
        kept = 7 * points // 8
        label = f"frame {number} (N = {points})"
        if len(group) != kept:
            errors.append(f"{label}: {len(group)} channels, want {kept}")
            continue
        if np.any(group[:, 1] != key):
            errors.append(f"{label}: frame index {group[0, 1]}, want {key}")
        if np.any(group[:, 2] != np.arange(kept)):
            errors.append(f"{label}: channels out of order")
        if np.any(group[:, 3] != want["flags"]):
            errors.append(f"{label}: flags {sorted(set(group[:, 3].tolist()))}, want {want['flags']}")
        bad = np.nonzero((group[:, 4] != want["re"]) | (group[:, 5] != want["im"]))[0]
        if len(bad) and not want.get("corrupt"):
            first = bad[0]
            errors.append(f"{label}: {len(bad)} channels differ, first channel {first} got "
                          f"{group[first, 4]},{group[first, 5]} want {want['re'][first]},{want['im'][first]}")
        pulse = int(group[0, 0]) in overflow_cycles
        if pulse != bool(want["flags"] & 8):
            errors.append(f"{label}: overflow pulse {pulse}, flag {bool(want['flags'] & 8)}")
        # Latency from the input slot of count fN + u + 2 Nmax - 1
        slots = group[:, 2] + group[:, 2] // 7
        source = frame * points + slots + 2 * max_points - 1 - stim["first_count"]
        latencies.update((group[:, 0] - out["input_cycle"] - slot_cycle(source)).tolist())

    if len(latencies) > 1:
        errors.append(f"latency is not fixed: {sorted(latencies)[:8]} cycles")
    latency = min(latencies) if latencies else None
    return errors, (groups, expected, latency)


def accuracy(stim, case, groups, expected, log):
    """Arithmetic noise against a floating-point PFB of the same 8-bit input."""
    points = 1 << case["log2n"]
    max_points = 1 << case["max_log2n"]
    stride = max_points // points
    shift = bin(stim["scale"] & ((1 << 13) - 1) & ~((1 << (13 - case["log2n"])) - 1)).count("1")
    proto = stim["proto"].astype(np.float64)
    x = (stim["re"] + 1j * stim["im"]).astype(np.complex128)
    first_frame = stim["start"] // points
    bins = chan_model.kept_bins(points)
    branch = np.arange(points)
    noise = []
    for number, want in enumerate(expected):
        frame = want["frame"]
        if frame - first_frame < chan_model.REFILL_FRAMES or number >= len(groups):
            continue
        v = np.zeros(points, dtype=np.complex128)
        for tap in range(chan_model.TAPS):
            offset = (frame - 7 + tap) * points + branch - stim["first_count"]
            v += proto[tap * max_points + branch * stride] * x[offset]
        reference = np.fft.fft(v / 2.0 ** chan_model.COEF_SHIFT)[bins]
        group = np.array(groups[number], dtype=np.int64)
        fixed = (group[:, 4] + 1j * group[:, 5]) * 2.0 ** shift
        noise.append(np.abs(fixed - reference) ** 2 / 2.0)
    if not noise:
        return None
    error_power = float(np.mean(np.concatenate(noise)))

    # Input quantization noise, 1/12 of an 8-bit LSB squared per part and sample
    lsb = 256.0
    gain = np.sum(proto[np.add.outer(np.arange(chan_model.TAPS) * max_points,
                                     branch * stride)] ** 2) / 2.0 ** (2 * chan_model.COEF_SHIFT)
    quantization = lsb ** 2 / 12.0 * gain
    margin = 10.0 * np.log10(quantization / error_power)
    log(f"accuracy: {len(noise)} valid frames, arithmetic noise {error_power:.4g}, "
        f"input quantization noise {quantization:.4g} (output units before scaling)")
    return margin


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--sim", required=True, help="testbench binary")
    parser.add_argument("--dir", required=True, help="work folder")
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()

    case = CASES[args.case]
    name = args.case

    def log(text):
        print(f"[{name}] {text}", flush=True)

    os.makedirs(args.dir, exist_ok=True)
    rng = np.random.default_rng(case["seed"])
    log(f"writing stimulus, N = {1 << case['log2n']}, build Nmax = {1 << case['max_log2n']}")
    stim = make_stimulus(case, rng)
    write_stimulus(stim, args.dir)

    out_path = os.path.join(args.dir, "out.txt")
    if os.path.exists(out_path):
        os.remove(out_path)
    log(f"running {args.sim}")
    try:
        run = subprocess.run([args.sim, f"+dir={args.dir}"], timeout=args.timeout, check=False)
        sim_ok = run.returncode == 0
        if not sim_ok:
            log(f"testbench exited with code {run.returncode}")
    except subprocess.TimeoutExpired:
        log(f"testbench timed out after {args.timeout} s")
        sim_ok = False

    errors = []
    result = None
    if not os.path.exists(out_path):
        errors.append("testbench wrote no output")
    else:
        try:
            out = parse_output(out_path)
            errors, result = check(stim, case, out, log)
        except ValueError as error:
            errors.append(str(error))
    if not sim_ok:
        errors.append("testbench failed")

    if result is not None and result[2] is not None:
        log(f"latency: kept channel at slot u of frame f leaves {result[2]} cycles after the "
            f"input slot of count fN + u + {2 * (1 << case['max_log2n']) - 1}")
    if case["kind"] == "gauss" and result is not None:
        margin = accuracy(stim, case, result[0], result[1], log)
        if margin is None:
            errors.append("no valid frame to measure accuracy on")
        else:
            log(f"accuracy: arithmetic noise is {margin:.2f} dB below the input quantization noise "
                f"(target {ACCURACY_TARGET_DB:.0f} dB)")
            if margin < ACCURACY_TARGET_DB:
                errors.append(f"accuracy margin {margin:.2f} dB is below {ACCURACY_TARGET_DB:.0f} dB")

    for error in errors[:20]:
        log(f"error: {error}")
    print(f"TEST {name} {'FAIL' if errors else 'PASS'}", flush=True)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
