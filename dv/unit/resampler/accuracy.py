#!/usr/bin/env python3
"""Resampler accuracy against exact fractional delays."""

import argparse
import os
import subprocess
import sys

import numpy as np
from scipy import signal

TARGET_DB = -40.0
USEFUL_BAND = 0.4375
PERIOD = 1024
RMS = 24.0
SEED = 20
FIRST_COUNT = (1 << 33) + 12345
LATENCY = 144
FRACTION = 1 << 40
OUTPUT_SCALE = 256.0

# Constant delays, one per block, spread over every 64th of the phase range
DELAY_BASE = 37
DELAY_COUNT = 64
BLOCK = PERIOD + 64

# A delay that crosses 38 upward and then downward
RAMP_START = 37.6
RAMP_OUTPUTS = 8192
RAMP_INC = FRACTION // RAMP_OUTPUTS

# Welch analysis of the ramp, whose window spreads each bin over four neighbours
WELCH_SEGMENT = PERIOD
WELCH_GUARD = 4


def signed_bins(length):
    return np.fft.fftfreq(length, 1.0 / length).astype(np.int64)


def make_input(rng):
    """One period of band-limited noise with a flat spectrum, quantized to 8 bits."""
    bins = signed_bins(PERIOD)
    in_band = np.abs(bins) < USEFUL_BAND * PERIOD
    spectrum = np.where(in_band, np.exp(2j * np.pi * rng.random(PERIOD)), 0.0)
    wave = np.fft.ifft(spectrum)
    wave *= RMS / np.sqrt(np.mean(wave.real ** 2))
    re = np.clip(np.round(wave.real), -127, 127).astype(np.int64)
    im = np.clip(np.round(wave.imag), -127, 127).astype(np.int64)
    return re, im


def make_segments(start, rng):
    """Delay segments as (count, delay, increment) in units of 2^-40 samples."""
    segments = []
    delays = []
    for index in range(DELAY_COUNT):
        delay = DELAY_BASE + (index + rng.random()) / DELAY_COUNT
        raw = int(round(delay * FRACTION))
        segments.append((start + index * BLOCK, raw, 0))
        delays.append(raw)
    ramp_at = start + DELAY_COUNT * BLOCK
    ramp_raw = int(round(RAMP_START * FRACTION))
    segments.append((ramp_at, ramp_raw, RAMP_INC))
    segments.append((ramp_at + RAMP_OUTPUTS, ramp_raw + RAMP_OUTPUTS * RAMP_INC, -RAMP_INC))
    return segments, delays, ramp_at


def delay_of(segments, count):
    """Delay of one output as the model evaluator steps it, in units of 2^-40."""
    chosen = segments[0]
    for segment in segments:
        if segment[0] <= count:
            chosen = segment
    at, raw, inc = chosen
    return raw + (count - at) * inc


def exact(spectrum, times):
    """Trigonometric interpolation of the periodic input at real times."""
    bins = signed_bins(PERIOD)
    result = np.empty(len(times), dtype=complex)
    for first in range(0, len(times), 2048):
        chunk = times[first:first + 2048]
        phase = np.exp(2j * np.pi * np.outer(chunk, bins) / PERIOD)
        result[first:first + 2048] = phase @ spectrum / PERIOD
    return result


def write_stimulus(folder, first, start, slots, segments, re, im):
    with open(os.path.join(folder, "stimulus.txt"), "w") as handle:
        handle.write(f"{first} {start} {slots} {len(segments)}\n")
        for at, raw, inc in segments:
            handle.write(f"{at} {raw} {inc}\n")
        counts = first + np.arange(slots)
        for index in counts % PERIOD:
            handle.write(f"{re[index]} {im[index]}\n")


def read_outputs(folder):
    outputs = {}
    with open(os.path.join(folder, "outputs.txt")) as handle:
        for line in handle:
            count, re, im, delay, fill = (int(field) for field in line.split())
            if count in outputs:
                sys.exit(f"resampler_accuracy: output {count} appears twice")
            outputs[count] = (re, im, delay, fill)
    return outputs


def collect(outputs, counts):
    """Outputs of the given counts, which must all be present and unflagged."""
    values = np.empty(len(counts), dtype=complex)
    for index, count in enumerate(counts):
        if count not in outputs:
            raise ValueError(f"output {count} is missing")
        re, im, delay, fill = outputs[count]
        if delay or fill:
            raise ValueError(f"output {count} is flagged (delay {delay}, fill {fill})")
        values[index] = complex(re, im) / OUTPUT_SCALE
    return values


def db(value):
    return 10.0 * np.log10(max(value, 1e-30))


def constant_blocks(outputs, spectrum, start, delays):
    """Worst bin and worst band average over the constant delays, exact per bin."""
    bins = signed_bins(PERIOD)
    in_band = np.abs(bins) < USEFUL_BAND * PERIOD
    worst_bin = -np.inf
    worst_band = -np.inf
    for index, raw in enumerate(delays):
        first = start + index * BLOCK + (BLOCK - PERIOD)
        counts = np.arange(first, first + PERIOD)
        got = collect(outputs, counts)
        want = exact(spectrum, (counts % PERIOD) - raw / FRACTION)
        # Order both by count modulo the period so that bins line up with the input
        order = np.argsort(counts % PERIOD)
        error = np.fft.fft((got - want)[order])
        reference = np.fft.fft(want[order])
        ratio = np.abs(error[in_band]) ** 2 / np.abs(reference[in_band]) ** 2
        worst_bin = max(worst_bin, db(ratio.max()))
        worst_band = max(worst_band, db(np.sum(np.abs(error[in_band]) ** 2) /
                                        np.sum(np.abs(reference[in_band]) ** 2)))
    return worst_bin, worst_band


def ramp(outputs, spectrum, segments, ramp_at):
    """Worst bin and band average of the moving delay, by Welch's method."""
    counts = np.arange(ramp_at, ramp_at + 2 * RAMP_OUTPUTS)
    got = collect(outputs, counts)
    raws = np.array([delay_of(segments, int(count)) for count in counts], dtype=np.float64)
    want = exact(spectrum, (counts % PERIOD) - raws / FRACTION)
    settings = dict(fs=1.0, window="blackmanharris", nperseg=WELCH_SEGMENT,
                    return_onesided=False, detrend=False, scaling="spectrum")
    frequency, error_power = signal.welch(got - want, **settings)
    _, reference_power = signal.welch(want, **settings)
    edge = (USEFUL_BAND * WELCH_SEGMENT - WELCH_GUARD) / WELCH_SEGMENT
    keep = np.abs(frequency) <= edge
    ratio = error_power[keep] / reference_power[keep]
    crossed = int(np.floor(raws.max() / FRACTION)) - int(np.floor(raws.min() / FRACTION))
    return db(ratio.max()), db(error_power[keep].sum() / reference_power[keep].sum()), edge, crossed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--coef", required=True)
    args = parser.parse_args()
    os.makedirs(args.dir, exist_ok=True)

    # Build the input, the delays and the stimulus file
    rng = np.random.default_rng(SEED)
    re, im = make_input(rng)
    spectrum = np.fft.fft(re + 1j * im)
    start = ((FIRST_COUNT + 1100) // 512 + 1) * 512
    segments, delays, ramp_at = make_segments(start, rng)
    last_output = ramp_at + 2 * RAMP_OUTPUTS + 64
    slots = last_output + LATENCY + 1 - FIRST_COUNT
    write_stimulus(args.dir, FIRST_COUNT, start, slots, segments, re, im)
    print(f"resampler_accuracy: {DELAY_COUNT} constant delays of {PERIOD} outputs and a "
          f"{2 * RAMP_OUTPUTS}-output ramp, {slots} slots", flush=True)

    # Run the testbench, which also checks every output against its model
    print("resampler_accuracy: running the testbench", flush=True)
    run = subprocess.run([args.sim, f"+accuracy={args.dir}", f"+coef={args.coef}",
                          "+verilator+seed+1", "+verilator+rand+reset+2"],
                         capture_output=True, text=True)
    with open(os.path.join(args.dir, "sim.log"), "w") as handle:
        handle.write(run.stdout + run.stderr)
    if run.returncode != 0 or "TEST resampler_accuracy_run PASS" not in run.stdout:
        print(run.stdout[-3000:] + run.stderr[-2000:])
        print("resampler_accuracy: the testbench failed")
        print("TEST resampler_accuracy FAIL")
        return 1

    # Measure the error in the useful band
    try:
        outputs = read_outputs(args.dir)
        block_bin, block_band = constant_blocks(outputs, spectrum, start, delays)
        ramp_bin, ramp_band, edge, crossed = ramp(outputs, spectrum, segments, ramp_at)
    except ValueError as problem:
        print(f"resampler_accuracy: {problem}")
        print("TEST resampler_accuracy FAIL")
        return 1
    print(f"resampler_accuracy: constant delays, worst bin {block_bin:.2f} dB, "
          f"worst band average {block_band:.2f} dB", flush=True)
    print(f"resampler_accuracy: moving delay across {crossed} integer(s), worst bin "
          f"{ramp_bin:.2f} dB up to {edge:.4f} cycles per sample, band average "
          f"{ramp_band:.2f} dB", flush=True)
    figure = max(block_bin, ramp_bin)
    passed = figure <= TARGET_DB and crossed >= 1
    print(f"resampler_accuracy: interpolation error {figure:.2f} dB, target {TARGET_DB:.0f} dB")
    print(f"TEST resampler_accuracy {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
