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
# RAM group of an injection as the testbench codes it, and whether it inverts two bits
INJECT_GROUPS = {"history": (0, 1), "delay": (1, 0), "reorder": (2, 0)}
GAIN_LIMIT = 1024
CHANNEL_PIPELINE = 12

# A switch is armed only after the previous one has left the channel stage,
# which sees frame fN about 2 Nmax samples after the polyphase input does.
ARM_MARGIN = 512
ARM_LEAD = 64

# Each plan entry is (log2 N, frames) or (log2 N, frames, count modulo Nmax of the switch)
CASES = {
    "exact_n1024": dict(max_log2n=10, plan=[(10, 14)], kind="random", seed=11),
    "saturate_n1024": dict(max_log2n=10, plan=[(10, 10)], kind="loud", seed=12),
    "exact_n512_max1024": dict(max_log2n=10, plan=[(9, 12)], kind="random", seed=13),
    "exact_n256_max1024": dict(max_log2n=10, plan=[(8, 12)], kind="random", seed=14),
    "ecc_history_n1024": dict(max_log2n=10, plan=[(10, 18)], kind="random", seed=17, inject=8),
    "ecc_delay_n1024": dict(max_log2n=10, plan=[(10, 12)], kind="random", seed=22, inject=6,
                            group="delay"),
    "ecc_reorder_n1024": dict(max_log2n=10, plan=[(10, 12)], kind="random", seed=23, inject=6,
                              group="reorder"),
    "resize_n1024_n512": dict(max_log2n=10, plan=[(10, 8), (9, 10)], kind="random", seed=18),
    "resize_n1024_n256_n1024": dict(max_log2n=10, plan=[(10, 8), (8, 8), (10, 9)], kind="random",
                                    seed=19),
    "resize_n512_n256_n1024": dict(max_log2n=10, plan=[(9, 8), (8, 8, 512), (10, 9)], kind="random",
                                   seed=20),
    "powerup_lines_n1024": dict(max_log2n=10, plan=[(10, 10)], kind="random", seed=24,
                                powerup=-(1 << (chan_model.WIDTH - 1))),
    "exact_n8192": dict(max_log2n=13, plan=[(13, 9)], kind="random", seed=15),
    "accuracy_n8192": dict(max_log2n=13, plan=[(13, 10)], kind="gauss", seed=16),
    "lengths_max8192": dict(max_log2n=13,
                            plan=[(13, 8), (8, 8), (13, 8), (9, 8), (11, 8, 2048), (12, 8),
                                  (8, 8, 4096), (10, 8)],
                            kind="random", seed=21),
}


def windowed_sinc(points):
    """Prototype for N channels over eight taps, scaled to 18 bits."""
    length = chan_model.TAPS * points
    offset = np.arange(length) - (length - 1) / 2.0
    shape = np.sinc(offset / points) * np.hanning(length)
    shape *= chan_model.LIMIT / np.max(np.abs(shape))
    return np.round(shape).astype(np.int64)


def plan_segments(case, rng):
    """Switch count, arm count, length, frames and settings of each run of one length."""
    max_points = 1 << case["max_log2n"]
    result = []
    at = START
    arm = -1
    for number, entry in enumerate(case["plan"]):
        log2n, frames = entry[0], entry[1]
        points = 1 << log2n
        if number > 0:
            previous = result[-1]
            old_points = 1 << previous["log2n"]
            arm = previous["at"] + 2 * max_points + ARM_MARGIN
            lowest = max(previous["at"] + previous["frames"] * old_points, arm + ARM_LEAD)
            step = max(512, old_points, points)
            at = -(-lowest // step) * step
            while len(entry) > 2 and at % max_points != entry[2]:
                at += step
            previous["frames"] = (at - previous["at"]) // old_points
        if case["kind"] == "gauss":
            schedule = RECOMMENDED_SCHEDULE
        elif case["kind"] == "loud":
            schedule = 0
        else:
            schedule = int(rng.integers(0, 1 << 13) | rng.integers(0, 1 << 13))
        result.append({
            "at": at,
            "arm": arm,
            "log2n": log2n,
            "frames": frames,
            "scale": schedule,
            "fmt": int(rng.integers(0, 2)),
            "bank": number % 2,
            "epoch": int(rng.integers(0, 1 << 16)),
        })
    return result


def make_stimulus(case, rng, settings_rng):
    max_points = 1 << case["max_log2n"]
    segments = plan_segments(case, settings_rng)
    first_count = START - PRE_START
    last = segments[-1]
    span = last["at"] + (last["frames"] << last["log2n"]) - START
    total = PRE_START + span + 2 * max_points + TAIL
    counts = first_count + np.arange(total)
    live = counts >= START

    if case["kind"] == "gauss":
        # Take 8-bit Gaussian samples, as the resampler scales them
        points = 1 << segments[0]["log2n"]
        proto = np.zeros(chan_model.TAPS * max_points, dtype=np.int64)
        shape = windowed_sinc(points)
        stride = max_points // points
        for tap in range(chan_model.TAPS):
            proto[tap * max_points + np.arange(points) * stride] = shape[tap * points:(tap + 1) * points]
        raw = np.clip(np.round(GAUSS_SIGMA * rng.standard_normal((2, total))), -127, 127).astype(np.int64)
        re = raw[0] * 256
        im = raw[1] * 256
        flags = np.zeros(total, dtype=np.int64)
    else:
        # Take random coefficients and a level that changes every 256 samples
        proto = rng.integers(-chan_model.LIMIT, chan_model.LIMIT + 1, chan_model.TAPS * max_points)
        levels = np.array([1 << 4, 1 << 7, 1 << 10, (1 << 15) - 1])
        if case["kind"] == "loud":
            levels = np.array([1 << 14, (1 << 15) - 1])
        block_of = (counts - first_count) // 256
        level = rng.choice(levels, size=block_of.max() + 1)[block_of]
        re = np.round(rng.uniform(-1.0, 1.0, total) * level).astype(np.int64)
        im = np.round(rng.uniform(-1.0, 1.0, total) * level).astype(np.int64)

        # Flag many samples before the start, a few in every segment, and one just before each switch
        flags = np.where(live, 0, rng.integers(0, 4, total))
        for number, segment in enumerate(segments):
            points = 1 << segment["log2n"]
            frames = segment["frames"]
            for bit, first_flagged in ((1, 3), (2, frames - 4)):
                frame = int(rng.integers(max(first_flagged, 0), max(first_flagged, 0) + 2))
                flags[segment["at"] - first_count + frame * points + int(rng.integers(0, points))] |= bit
            if number > 0:
                flags[segment["at"] - first_count - 1 - int(rng.integers(0, 16))] |= int(rng.integers(1, 4))

    # Corrupt writes in the middle quarter of one frame, two bits of history
    # words or one bit of FFT delay-line or reorder words
    inject = (-1, -1)
    if "inject" in case:
        points = 1 << segments[0]["log2n"]
        frame_start = START + case["inject"] * points
        inject = (frame_start + points // 4, frame_start + points // 2)

    # Gains of both banks, loaded for the banks in use
    banks = sorted({segment["bank"] for segment in segments})
    kept = 7 * max_points // 8
    gains = settings_rng.integers(-GAIN_LIMIT, GAIN_LIMIT + 1, (2, 2, kept))

    return {
        "segments": segments,
        "inject": inject,
        "inject_group": INJECT_GROUPS[case.get("group", "history")],
        "max_log2n": case["max_log2n"],
        "scale": segments[0]["scale"],
        "start": START,
        "first_count": first_count,
        "proto": proto,
        "re": re,
        "im": im,
        "flags": flags,
        "gains": gains,
        "banks": banks,
        "readback": rng.integers(0, chan_model.TAPS * max_points, READBACKS),
    }


def write_stimulus(stim, folder):
    kept = stim["gains"].shape[2]
    with open(os.path.join(folder, "cfg.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{stim['first_count']} {len(stim['re'])} {LEAD} {len(stim['readback'])} "
                     f"{stim['inject'][0]} {stim['inject'][1]} {INJECT_BITS[0]} {INJECT_BITS[1]} "
                     f"{len(stim['segments'])} {len(stim['banks']) * kept} "
                     f"{stim['inject_group'][0]} {stim['inject_group'][1]}\n")
    with open(os.path.join(folder, "segments.txt"), "w", encoding="ascii") as handle:
        for segment in stim["segments"]:
            handle.write(f"{segment['arm']} {segment['at']} {segment['log2n']} {segment['scale']} "
                         f"{segment['fmt']} {segment['bank']} {segment['epoch']}\n")
    with open(os.path.join(folder, "gains.txt"), "w", encoding="ascii") as handle:
        for bank in stim["banks"]:
            for channel in range(kept):
                word = ((int(stim["gains"][bank, 1, channel]) & 0xFFFF) << 16) | \
                    (int(stim["gains"][bank, 0, channel]) & 0xFFFF)
                if word >= 1 << 31:
                    word -= 1 << 32
                handle.write(f"{bank} {channel} {word}\n")
    np.savetxt(os.path.join(folder, "proto.txt"), stim["proto"], fmt="%d")
    np.savetxt(os.path.join(folder, "samples.txt"),
               np.stack([stim["re"], stim["im"], stim["flags"]], axis=1), fmt="%d")
    np.savetxt(os.path.join(folder, "readback.txt"), stim["readback"], fmt="%d")


def parse_output(path):
    result = {"input_cycle": None, "bins": [], "channels": [], "overflow": [], "end": None,
              "readback": []}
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
            elif kind == "C":
                result["channels"].append(values)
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
    pfb_events, fft_events, chan_events = out["end"]
    injected = "inject" in case
    history = injected and case.get("group", "history") == "history"
    if chan_events or (pfb_events > 0) != history or (fft_events > 0) != (injected and not history):
        errors.append(f"RAM error events: pfb {pfb_events}, fft {fft_events}, channel {chan_events}")
    log(f"check: {pfb_events} RAM error events in the polyphase front end, {fft_events} in the FFT")

    # Table read-back
    if len(out["readback"]) != len(stim["readback"]):
        errors.append(f"{len(out['readback'])} table reads answered of {len(stim['readback'])}")
    for index, rdata, ded in out["readback"]:
        want = int(stim["proto"][index])
        if rdata != want or ded:
            errors.append(f"table read {index}: got {rdata} ded {ded}, want {want}")

    # Group the bins and the channels by frame
    groups = []
    for values in out["bins"]:
        if values[2] == 0:
            groups.append([])
        if not groups:
            errors.append("FFT output starts in the middle of a frame")
            break
        groups[-1].append(values)
    channel_groups = []
    for values in out["channels"]:
        if values[7] == 0:
            channel_groups.append([])
        if not channel_groups:
            errors.append("channel output starts in the middle of a frame")
            break
        channel_groups[-1].append(values)
    expected = chan_model.expected_frames(stim, stim["segments"])

    # Frames that read the corrupted history words, one to seven frames later
    if history:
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
    channel_latencies = set()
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

        # Channel stage: settings of the frame's own segment, chunk marks and requantized values
        if number >= len(channel_groups):
            errors.append(f"{label}: missing at the channel stage output")
            continue
        chans = np.array(channel_groups[number], dtype=np.int64)
        if len(chans) != kept:
            errors.append(f"{label}: {len(chans)} channel stage outputs, want {kept}")
            continue
        segment = want["segment"]
        chunk_index, chunk_first, chunk_last = chan_model.chunk_marks(frame * points, points)
        gain_re = stim["gains"][segment["bank"], 0, :kept]
        gain_im = stim["gains"][segment["bank"], 1, :kept]
        c8_re, c8_im, c4_re, c4_im, clipped = chan_model.requantize(want["re"], want["im"], gain_re,
                                                                    gain_im)
        marks = {
            "chunk index": (chans[:, 1], chunk_index),
            "length": (chans[:, 2], np.full(kept, segment["log2n"])),
            "format": (chans[:, 3], np.full(kept, segment["fmt"])),
            "epoch": (chans[:, 4], np.full(kept, segment["epoch"])),
            "chunk first": (chans[:, 5], chunk_first.astype(np.int64)),
            "chunk last": (chans[:, 6], chunk_last.astype(np.int64)),
            "channel": (chans[:, 7], np.arange(kept)),
            "flags": (chans[:, 8], np.full(kept, want["flags"])),
        }
        if not want.get("corrupt"):
            marks.update({
                "saturation": (chans[:, 9], clipped.astype(np.int64)),
                "8+8 value": (np.stack([chans[:, 10], chans[:, 11]]), np.stack([c8_re, c8_im])),
                "4+4 value": (np.stack([chans[:, 12], chans[:, 13]]), np.stack([c4_re, c4_im])),
                "saturation pulse": (chans[:, 14], clipped.astype(np.int64)),
            })
        for name, (got, wanted) in marks.items():
            if np.any(got != wanted):
                place = int(np.nonzero(np.any(np.atleast_2d(got != wanted), axis=0))[0][0])
                errors.append(f"{label}: channel stage {name} differs from channel {place} on")
        channel_latencies.update((chans[:, 0] - out["input_cycle"] - slot_cycle(source)).tolist())

    if len(latencies) > 1:
        errors.append(f"latency is not fixed: {sorted(latencies)[:8]} cycles")
    if len(channel_latencies) > 1:
        errors.append(f"channel stage latency is not fixed: {sorted(channel_latencies)[:8]} cycles")
    latency = min(latencies) if latencies else None
    if channel_latencies and latency is not None and min(channel_latencies) != latency + CHANNEL_PIPELINE:
        errors.append(f"channel stage output {min(channel_latencies) - latency} cycles after the FFT, "
                      f"want {CHANNEL_PIPELINE}")

    # First valid frame after every start or switch
    for segment in stim["segments"]:
        points = 1 << segment["log2n"]
        frames = [(number, want) for number, want in enumerate(expected) if want["segment"] is segment]
        valid = [want["frame"] for number, want in frames
                 if number < len(groups) and not groups[number][0][3] & 1]
        if not valid:
            errors.append(f"no valid frame after the switch at {segment['at']} (N = {points})")
            continue
        end = (valid[0] + 1) * points - segment["at"]
        log(f"check: N = {points} from count {segment['at']} (modulo Nmax {segment['at'] % max_points}), "
            f"first valid frame is number {valid[0] - segment['at'] // points + 1}, "
            f"complete {end // points} frames after the switch")
        if end > 9 * points:
            errors.append(f"first valid frame after the switch at {segment['at']} ends {end} samples later")
    return errors, (groups, expected, latency)


def accuracy(stim, case, groups, expected, log):
    """Arithmetic noise against a floating-point PFB of the same 8-bit input."""
    log2n = stim["segments"][0]["log2n"]
    points = 1 << log2n
    max_points = 1 << case["max_log2n"]
    stride = max_points // points
    shift = bin(stim["scale"] & ((1 << 13) - 1) & ~((1 << (13 - log2n)) - 1)).count("1")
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
    settings_rng = np.random.default_rng(case["seed"] + 1000)
    lengths = " then ".join(str(1 << entry[0]) for entry in case["plan"])
    log(f"writing stimulus, N = {lengths}, build Nmax = {1 << case['max_log2n']}")
    stim = make_stimulus(case, rng, settings_rng)
    write_stimulus(stim, args.dir)

    out_path = os.path.join(args.dir, "out.txt")
    if os.path.exists(out_path):
        os.remove(out_path)
    log(f"running {args.sim}")
    try:
        # Start every flop from a random value, seeded by the case
        command = [args.sim, f"+dir={args.dir}", "+verilator+rand+reset+2",
                   f"+verilator+seed+{case['seed']}"]
        if "powerup" in case:
            log(f"flop delay lines power up at {case['powerup']}")
            command.append(f"+powerup_word={case['powerup']}")
        run = subprocess.run(command, timeout=args.timeout, check=False)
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
