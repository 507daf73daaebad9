#!/usr/bin/env python3
"""Stimulus, bit-exact model and spur measurement for the phase rotator testbench."""

import argparse
import math
import os
import random
import subprocess
import sys
import time

import numpy as np

STREAM = 1
STEP = 64
PUBLISH_LEAD = 112
LAG = 146
INDEX_MASK = (1 << 13) - 1
SPUR_SAMPLES = 65536
SPUR_BIN = 5461
SPUR_AMPLITUDE = 32000


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


QUARTER = [round_half_away((2 ** 17 - 1) * math.sin(2 * math.pi * (i + 0.5) / 4096)) for i in range(1024)]


def lfsr_next(state):
    feedback = ((state >> 31) ^ (state >> 21) ^ (state >> 1) ^ state) & 1
    return ((state << 1) & 0xFFFF_FFFF) | feedback


def sine_cosine(address):
    quadrant, index = address >> 10, address & 1023
    forward, mirror = QUARTER[index], QUARTER[1023 - index]
    return {
        0: (forward, mirror),
        1: (mirror, -forward),
        2: (-forward, -mirror),
        3: (-mirror, forward),
    }[quadrant]


def sat16(value):
    return max(-32767, min(32767, value))


def rotate(re, im, theta, dither):
    address = ((theta + dither) % (1 << 32)) >> 20
    sine, cosine = sine_cosine(address)
    out_re = sat16((re * cosine - im * sine + (1 << 16)) >> 17)
    out_im = sat16((re * sine + im * cosine + (1 << 16)) >> 17)
    return out_re, out_im


class Switch:
    def __init__(self, pending=0, at=0, cur=(0, 0), nxt=(0, 0)):
        self.pending, self.at, self.cur, self.next = pending, at, cur, nxt

    def line(self):
        return (f"s {self.pending} {self.at:016x} {self.cur[0]} {self.cur[1]} "
                f"{self.next[0]} {self.next[1]}")


def build(name):
    """Samples, step records and bank changes of one case, keyed by slot count."""
    rng = random.Random(f"rotator/{name}")
    first = 0x0000_0042_0000_0000 + rng.randrange(1 << 16) * 8192
    switches = {}
    if name == "random_exact":
        # Cross a 2^32 boundary of the count while a switch is pending
        first = 0x0000_0042_FFFF_F000
        samples = 9 * 8192 // 8 + 8192
        start = first + 1024
        plan = [
            (start, (1, 1), False),
            (start + 2048, (1, 0), False),
            (start + 4096, (0, 1), False),
            (start + 6144, (1, 1), False),
        ]
        records = {}
        for step_start in range(first, first + samples + STEP, STEP):
            records[step_start] = (rng.randrange(1 << 32), rng.randrange(1 << 32))
    else:
        samples = SPUR_SAMPLES
        start = first
        dither = 1 if name == "spur_dither" else 0
        plan = [(start, (1, dither), True)]
        theta0 = rng.randrange(1 << 32)
        increment = SPUR_BIN << 16
        records = {step_start: ((theta0 + (step_start - start) * increment) % (1 << 32), increment)
                   for step_start in range(first, first + samples + STEP, STEP)}

    # Arm 512 samples ahead and land 256 after, as the control block would
    state = Switch()
    switches[first + LAG - 1] = Switch()
    for at, bank, immediate in plan:
        state = Switch(1, at, state.cur, bank)
        switches[first + LAG - 1 if immediate else at - 512 + LAG] = state
        state = Switch(0, 0, bank, bank)
        switches[at + 256 + LAG] = state

    data = []
    for n in range(first, first + samples):
        if name == "random_exact":
            pick = rng.random()
            if pick < 0.1:
                re, im = rng.choice([32767, -32767, -32768, 0]), rng.choice([32767, -32767, -32768, 0])
            else:
                re, im = rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)
            flags = rng.randrange(4)
        else:
            re, im, flags = SPUR_AMPLITUDE, 0, 0
        data.append((n, flags, re, im))
    return first, switches, records, data


def switch_at(switches, slot):
    chosen = Switch()
    for apply in sorted(switches):
        if apply <= slot:
            chosen = switches[apply]
    return chosen


def expected(first, switches, records, data):
    """Rotate every sample as the specification states, from its count alone."""
    results = []
    lfsr = None
    start = None
    for n, flags, re, im in data:
        state = switch_at(switches, n + LAG)
        use_next = state.pending and n >= state.at
        bank = state.next if use_next else state.cur
        if state.pending and n == state.at and not state.cur[0] and state.next[0]:
            start, lfsr = n, 0xACE1_0000 | STREAM
        step_start = n - (n % STEP)
        phase, increment = records[step_start]
        theta = (phase + (n - step_start) * increment) % (1 << 32)
        dither = (lfsr & 0xFFFFF) if (bank[1] and start is not None) else 0
        if bank[1] and start is None:
            raise ValueError("dither before the first start is not specified")
        out_re, out_im = rotate(re, im, theta, dither)
        results.append((n & INDEX_MASK, flags, out_re & 0xFFFF, out_im & 0xFFFF))
        if lfsr is not None:
            lfsr = lfsr_next(lfsr)
    return results


def write_stimulus(name, path):
    first, switches, records, data = build(name)
    shown = None
    with open(path, "w", encoding="ascii") as handle:
        for n, flags, re, im in data:
            slot = n + LAG
            for apply in sorted(switches):
                if (slot - 1 < apply or n == first) and apply <= slot:
                    handle.write(switches[apply].line() + "\n")
            step_start = (slot - PUBLISH_LEAD) - ((slot - PUBLISH_LEAD) % STEP)
            if step_start != shown:
                shown = step_start
                phase, increment = records.get(step_start, (0, 0))
                handle.write(f"r {step_start:016x} {phase:08x} {increment:08x}\n")
            handle.write(f"x {slot:016x} 1 {n & INDEX_MASK:04x} {flags:x} {re & 0xFFFF:04x} {im & 0xFFFF:04x}\n")
    print(f"rotator_ref: {name}: {len(data)} samples, {len(switches)} bank changes")


def read_output(path):
    results = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 4:
                raise ValueError(f"unparsed line: {line.strip()}")
            results.append(tuple(int(field, 16) for field in fields))
    return results


def signed16(value):
    return value - 65536 if value & 0x8000 else value


def worst_spur(results):
    signal = np.array([signed16(re) + 1j * signed16(im) for _, _, re, im in results[:SPUR_SAMPLES]])
    power = np.abs(np.fft.fft(signal)) ** 2
    carrier = power[SPUR_BIN]
    others = np.delete(power, SPUR_BIN)
    return 10 * math.log10(others.max() / carrier), int(np.argmax(power == others.max()))


def check(name, path):
    want = expected(*build(name))
    got = read_output(path)
    mismatches = sum(1 for a, b in zip(got, want) if a != b)
    ok = len(got) == len(want) and mismatches == 0
    for index, (a, b) in enumerate(zip(got, want)):
        if a != b:
            print(f"  sample {index}: got {a}, want {b}")
            break
    saturated = sum(1 for _, _, re, im in want if signed16(re) in (32767, -32767) or signed16(im) in (32767, -32767))
    print(f"  {len(got)} of {len(want)} outputs, {mismatches} mismatches, {saturated} at the saturation limit")
    print(f"TEST rotator_{name} {'PASS' if ok else 'FAIL'}")
    spur = None
    if name.startswith("spur") and len(got) >= SPUR_SAMPLES:
        spur, spur_bin = worst_spur(got)
        print(f"  worst spur {spur:.1f} dBc at bin {spur_bin}, carrier at bin {SPUR_BIN}")
    return ok, spur


def run(binary, workdir, name):
    stimulus = os.path.join(workdir, f"{name}.stim")
    output = os.path.join(workdir, f"{name}.out")
    write_stimulus(name, stimulus)
    if os.path.exists(output):
        os.remove(output)
    started = time.monotonic()
    result = subprocess.run([binary, f"+stim={stimulus}", f"+out={output}"], check=False)
    print(f"  simulation took {time.monotonic() - started:.1f} s and returned {result.returncode}")
    if result.returncode != 0:
        print(f"TEST rotator_{name} FAIL")
        return False, None
    try:
        return check(name, output)
    except (OSError, ValueError) as error:
        print(f"  {error}")
        print(f"TEST rotator_{name} FAIL")
        return False, None


def main():
    sys.stdout.reconfigure(line_buffering=True)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("binary")
    parser.add_argument("workdir")
    parser.add_argument("--case", choices=("random_exact", "spur_plain", "spur_dither"),
                        help="run only this case")
    args = parser.parse_args()
    if args.case:
        ok, _ = run(args.binary, args.workdir, args.case)
        return 0 if ok else 1
    results = {name: run(args.binary, args.workdir, name)
               for name in ("random_exact", "spur_plain", "spur_dither")}
    plain = results["spur_plain"][1]
    dithered = results["spur_dither"][1]
    lowered = plain is not None and dithered is not None and dithered < plain
    if plain is not None and dithered is not None:
        print(f"  worst spur without dither {plain:.1f} dBc, with dither {dithered:.1f} dBc")
    else:
        print("  a spur figure is missing")
    print(f"TEST rotator_dither_lowers_spur {'PASS' if lowered else 'FAIL'}")
    passed = all(ok for ok, _ in results.values()) and lowered
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
