#!/usr/bin/env python3
"""Stimulus and exact closed-form check for the model evaluator testbench."""

import argparse
import math
import os
import random
import subprocess
import sys
import time
from fractions import Fraction

STREAMS = 4
STEP = 64
PUBLISH_LEAD = 112
ENGINE_LEAD = 48
MASK48 = (1 << 48) - 1

DELAY_FRAC = (39, 55, 87, 117)
PHASE_FRAC = (48, 51, 79, 113)
DELAY_LOAD_SHIFT = (78, 62, 30, 0)
PHASE_LOAD_SHIFT = (65, 62, 34, 0)
DELAY_SUM_BITS = 144
PHASE_WRAP_BITS = 113
DELAY_BITS = 56

SAMPLE_RATE = 250e6
STEP_SECONDS = Fraction(STEP) / Fraction(250_000_000)


class Bank:
    def __init__(self, enable=0, model_load=0, dither=0, delay=(0, 0, 0, 0), phase=(0, 0, 0, 0)):
        self.enable = enable
        self.model_load = model_load
        self.dither = dither
        self.delay = tuple(delay)
        self.phase = tuple(phase)

    def copy(self, **changes):
        bank = Bank(self.enable, self.model_load, self.dither, self.delay, self.phase)
        for key, value in changes.items():
            setattr(bank, key, value)
        return bank

    def text(self):
        fields = [self.enable, self.model_load, self.dither]
        words = [f"{value & MASK48:012x}" for value in self.delay + self.phase]
        return " ".join(str(value) for value in fields) + " " + " ".join(words)


class Switch:
    def __init__(self, pending=0, at=0, cur=None, nxt=None):
        self.pending = pending
        self.at = at
        self.cur = cur or Bank()
        self.next = nxt or Bank()


class Schedule:
    """Bank history of every stream, as the control block would drive it."""

    def __init__(self):
        self.state = [Switch() for _ in range(STREAMS)]
        self.events = []
        self.jumps = []

    def _emit(self, apply, stream, anywhere=False):
        state = self.state[stream]
        assert anywhere or apply % STEP == 32, "events sit mid-window, away from the engine's read"
        earlier = [item[0] for item in self.events if item[1] == stream]
        assert not earlier or apply > max(earlier), "events of a stream must stay in order"
        self.events.append((apply, stream, Switch(state.pending, state.at, state.cur, state.next)))

    def arm(self, stream, at, bank, lead=512):
        state = self.state[stream]
        assert at % 512 == 0 and not state.pending
        state.pending, state.at, state.next = 1, at, bank
        self._emit(at - lead + 32, stream)

    def arm_at_count(self, stream, at, bank, apply):
        """Take an arm at any count, as the commit engine can, with its switch past the guard."""
        state = self.state[stream]
        assert at % 512 == 0 and not state.pending and at > apply + 1024
        state.pending, state.at, state.next = 1, at, bank
        self._emit(apply, stream, anywhere=True)

    def land(self, stream, after=256):
        state = self.state[stream]
        apply = state.at + after + 32
        state.cur = state.next
        state.next = state.cur.copy(model_load=0)
        state.pending = 0
        self._emit(apply, stream)

    def jump(self, apply, target):
        """Move the time base from count apply to count target, as a relock does."""
        assert apply % STEP == 32 and target > apply
        self.jumps.append((apply, target))
        self.events.append((apply, -1, Switch(0, target)))

    def sorted_events(self):
        return sorted(self.events, key=lambda item: item[0])


def random_segment(rng, enable=1, model_load=1):
    delay = tuple(rng.randrange(-(1 << 47), 1 << 47) for _ in range(4))
    phase = (rng.randrange(0, 1 << 48),) + tuple(rng.randrange(-(1 << 47), 1 << 47) for _ in range(3))
    return Bank(enable, model_load, rng.randrange(2), delay, phase)


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat_symmetric(value, bits):
    limit = (1 << (bits - 1)) - 1
    return max(-limit, min(limit, value))


def record_after(bank, updates):
    """Step record after a number of updates, from binomial sums, not by iteration."""
    k = updates
    binomials = (1, k, k * (k - 1) // 2, k * (k - 1) * (k - 2) // 6)
    delay_terms = [bank.delay[i] << DELAY_LOAD_SHIFT[i] for i in range(4)]
    phase_terms = [(bank.phase[0] & MASK48) << PHASE_LOAD_SHIFT[0]]
    phase_terms += [bank.phase[i] << PHASE_LOAD_SHIFT[i] for i in range(1, 4)]
    a0 = wrap_signed(sum(delay_terms[i] * binomials[i] for i in range(4)), DELAY_SUM_BITS)
    a1 = wrap_signed(sum(delay_terms[i + 1] * binomials[i] for i in range(3)), DELAY_SUM_BITS)
    b0 = sum(phase_terms[i] * binomials[i] for i in range(4)) % (1 << PHASE_WRAP_BITS)
    b1 = sum(phase_terms[i + 1] * binomials[i] for i in range(3))
    delay = sat_symmetric(a0 >> 77, DELAY_BITS)
    return (
        delay % (1 << DELAY_BITS),
        (a1 >> 83) % (1 << 48),
        b0 >> 81,
        (b1 >> 87) % (1 << 32),
    )


def switch_for_step(events, stream, start):
    chosen = Switch()
    for apply, target, state in events:
        if apply > start + ENGINE_LEAD:
            break
        if target == stream:
            chosen = state
    return chosen


def shown_start(count):
    return (count - PUBLISH_LEAD) // STEP * STEP


def window_starts(first_check, windows, jumps):
    """Starts of the windows the testbench sees, following the jumps of the time base."""
    starts = []
    start = first_check
    pending = sorted(jumps)
    while len(starts) < windows:
        starts.append(start)
        if pending and start == shown_start(pending[0][0]):
            start = shown_start(pending[0][1])
            pending.pop(0)
        else:
            start += STEP
    return starts


def expected_records(events, first_check, windows, jumps=()):
    """Walk the steps in order and apply the step-record contract per stream."""
    segments = [None] * STREAMS
    updates = [0] * STREAMS
    expected = {}
    for start in window_starts(first_check, windows, jumps):
        for stream in range(STREAMS):
            state = switch_for_step(events, stream, start)
            use_next = state.pending and start >= state.at
            bank = state.next if use_next else state.cur
            load = (state.pending and start == state.at and state.next.enable
                    and (not state.cur.enable or state.next.model_load))
            if load:
                segments[stream] = state.next
                updates[stream] = 0
            if bank.enable and segments[stream] is not None:
                fields = record_after(segments[stream], updates[stream])
                updates[stream] += 1
            else:
                fields = (0, 0, 0, 0)
            expected[(start, stream)] = (start,) + fields
    return expected


# Directed and random cases, all in real time

def case_random(rng, schedule, base):
    for stream in range(STREAMS):
        schedule.arm(stream, base + 512 * (stream + 1), random_segment(rng, model_load=rng.randrange(2)))
    for stream in range(STREAMS):
        schedule.land(stream)
    return 400


def case_load(rng, schedule, base):
    schedule.arm(0, base + 512, random_segment(rng))
    schedule.land(0)
    schedule.arm(0, base + 512 * 6, random_segment(rng, model_load=1))
    schedule.land(0)
    schedule.arm(0, base + 512 * 11, random_segment(rng, model_load=1))
    return 400


def case_continuity(rng, schedule, base):
    schedule.arm(1, base + 512, random_segment(rng))
    schedule.land(1)
    schedule.arm(1, base + 512 * 6, random_segment(rng, model_load=0))
    schedule.land(1)
    schedule.arm(1, base + 512 * 10, random_segment(rng, model_load=0))
    return 400


def case_stopped(rng, schedule, base):
    schedule.state[2].cur = random_segment(rng, enable=0)
    schedule._emit(base - 2048 + 32, 2)
    schedule.arm(2, base + 512 * 2, random_segment(rng))
    schedule.land(2)
    schedule.arm(2, base + 512 * 6, random_segment(rng, enable=0, model_load=1))
    schedule.land(2)
    schedule.arm(2, base + 512 * 12, random_segment(rng))
    return 400


def case_all_streams(rng, schedule, base):
    for stream in range(3):
        schedule.arm(stream, base + 512, random_segment(rng))
    for stream in range(3):
        schedule.land(stream)
    switch = base + 512 * 5
    schedule.arm(0, switch, random_segment(rng, model_load=1))
    schedule.arm(1, switch, random_segment(rng, model_load=0))
    schedule.arm(2, switch, random_segment(rng, enable=0, model_load=1))
    schedule.arm(3, switch, random_segment(rng, model_load=0))
    for stream in range(STREAMS):
        schedule.land(stream)
    return 400


def case_gain_only(rng, schedule, base):
    schedule.arm(3, base + 512, random_segment(rng))
    schedule.land(3)
    running = schedule.state[3].next
    schedule.arm(3, base + 512 * 7, running.copy(dither=1 - running.dither))
    schedule.land(3)
    schedule.arm(0, base + 512 * 2, random_segment(rng))
    schedule.land(0)
    schedule.arm(0, base + 512 * 9, random_segment(rng, model_load=1))
    return 400


def case_arm_race(rng, schedule, base):
    for stream in range(STREAMS):
        schedule.arm(stream, base + 512 * (stream + 1), random_segment(rng))
    for stream in range(STREAMS):
        schedule.land(stream)

    # Take stops and restarts at every count of a step, after a past switch count
    accept = base + 4096
    for offset in range(STEP // 2):
        stop = (accept + offset + 1024) // 512 * 512 + 512
        for stream in range(STREAMS):
            running = schedule.state[stream].cur
            schedule.arm_at_count(stream, stop, running.copy(enable=0, model_load=0), accept + offset)
            schedule.land(stream)
        accept = stop + 512
        start = (accept + offset + STEP // 2 + 1024) // 512 * 512 + 512
        for stream in range(STREAMS):
            schedule.arm_at_count(stream, start, random_segment(rng), accept + offset + STEP // 2)
            schedule.land(stream)
        accept = start + 512
    return (accept - base) // STEP + 16


def case_relock_jump(rng, schedule, base):
    schedule.arm(1, base + 512, random_segment(rng))
    schedule.land(1)
    schedule.arm(1, base + 512 * 4, random_segment(rng, enable=0, model_load=0))
    schedule.land(1)
    target = base + 512 * 8 + 32 + 1_000_037
    schedule.jump(base + 512 * 8 + 32, target)
    restart = (target // 512 + 4) * 512
    schedule.arm(1, restart, random_segment(rng), lead=1024)
    schedule.land(1)
    schedule.arm(2, restart + 512, random_segment(rng), lead=1024)
    return 400


# Geometric delay and fringe phase over a long segment

GEOMETRY = [
    # amplitude (samples), rotation phase (rad), offset (samples), sky frequency (Hz)
    (2.0e5, 1.0, -40.3, 10.0e9),
    (1.6e5, 0.35, 90.0, 22.0e9),
]
EARTH_RATE = 7.2921159e-5


def geometric_polynomials(amplitude, angle, offset, sky):
    """Cubic delay in samples and phase in turns, both per step, as exact rationals."""
    w = Fraction(EARTH_RATE)
    a = Fraction(amplitude)
    sin0 = Fraction(math.sin(angle))
    cos0 = Fraction(math.cos(angle))
    seconds = [STEP_SECONDS ** power for power in range(4)]
    delay = [
        Fraction(offset),
        a * w * cos0 * seconds[1],
        -a * w * w * sin0 / 2 * seconds[2],
        -a * w * w * w * cos0 / 6 * seconds[3],
    ]
    turns_per_sample = Fraction(sky) / Fraction(250_000_000)
    phase = [coefficient * turns_per_sample for coefficient in delay]
    phase[0] = Fraction(0.3125 + angle / 10)
    return delay, phase


def polynomial(coefficients, k):
    return sum(coefficient * k ** power for power, coefficient in enumerate(coefficients))


def forward_differences(coefficients):
    values = [polynomial(coefficients, k) for k in range(4)]
    return [values[0], values[1] - values[0], values[2] - 2 * values[1] + values[0],
            values[3] - 3 * values[2] + 3 * values[1] - values[0]]


def round_half_away(value):
    magnitude = math.floor(abs(value) + Fraction(1, 2))
    return magnitude if value >= 0 else -magnitude


def quantize(differences, fractions, unsigned_first):
    words = [round_half_away(value * (1 << bits)) for value, bits in zip(differences, fractions)]
    if unsigned_first:
        words[0] %= 1 << 48
    for word in words[1:]:
        assert -(1 << 47) <= word < (1 << 47), "difference out of range"
    return words


def case_long(seconds, geometry):
    def build(rng, schedule, base):
        delay, phase = geometric_polynomials(*GEOMETRY[geometry])
        bank = Bank(1, 1, 0, quantize(forward_differences(delay), DELAY_FRAC, False),
                    quantize(forward_differences(phase), PHASE_FRAC, True))
        schedule.arm(0, base, bank)
        steps = int(round(seconds * SAMPLE_RATE / STEP))
        return steps + 1
    return build


def case_saturation(sign):
    def build(rng, schedule, base):
        delay = (sign * (255 << 39), sign * ((1 << 47) - 1), 0, 0)
        schedule.arm(0, base, Bank(1, 1, 0, delay, (0, 0, 0, 0)))
        return 8_500_001
    return build


CASES = {
    "random_segments": case_random,
    "segment_load": case_load,
    "switch_continuity": case_continuity,
    "stopped_zeros": case_stopped,
    "all_streams": case_all_streams,
    "gain_only_arm": case_gain_only,
    "relock_jump": case_relock_jump,
    "arm_race": case_arm_race,
    "long_1s": case_long(1, 0),
    "long_10s_0": case_long(10, 0),
    "long_10s_1": case_long(10, 1),
    "long_sat_pos": case_saturation(1),
    "long_sat_neg": case_saturation(-1),
}
LONG_SAMPLES = 125


def build_case(name):
    rng = random.Random(f"model_eval/{name}")
    schedule = Schedule()
    base = 0x0000_0123_4567_0000 + rng.randrange(1 << 20) * 8192
    windows = CASES[name](rng, schedule, base)
    long_case = name.startswith("long")
    streams = 1 if long_case else STREAMS
    first_check = base if long_case else base - 1024
    start_count = first_check - 4 * STEP + PUBLISH_LEAD
    sample_every = (windows - 1) // LONG_SAMPLES if long_case else 1
    return {
        "events": schedule.sorted_events(),
        "jumps": schedule.jumps,
        "windows": windows,
        "first_check": first_check,
        "start_count": start_count,
        "sample_every": sample_every,
        "fast": long_case,
        "streams": streams,
        "geometry": int(name[-1]) if name.startswith("long_10s") else 0,
    }


def write_stimulus(name, path):
    case = build_case(name)
    with open(path, "w", encoding="ascii") as handle:
        cycles_per_step = 2 + 8 * case["streams"]
        handle.write(f"{case['streams']} {int(case['fast'])} {cycles_per_step} {case['start_count']:016x} "
                     f"{case['first_check']:016x} {case['windows']} {case['sample_every']} "
                     f"{len(case['events'])}\n")
        for apply, stream, state in case["events"]:
            handle.write(f"{apply:016x} {stream} {state.pending} {state.at:016x} "
                         f"{state.cur.text()} {state.next.text()}\n")
    print(f"model_eval_ref: {name}: {len(case['events'])} events, {case['windows']} windows")


def read_output(path):
    records = {}
    summary = None
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "end":
                summary = (int(fields[1]), int(fields[2]))
                continue
            if len(fields) != 7:
                raise ValueError(f"unparsed line: {line.strip()}")
            window, stream = int(fields[0], 16), int(fields[1])
            records[(window, stream)] = (int(fields[2], 16),) + tuple(int(f, 16) for f in fields[3:])
    if summary is None:
        raise ValueError("output has no end line, the simulation did not finish")
    return records, summary


def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def check_bounds(case, records):
    """Compare the published delay and phase with the ideal polynomials at every sampled step."""
    worst_delay = Fraction(0)
    worst_phase = Fraction(0)
    ok = True
    for stream in range(case["streams"]):
        delay_poly, phase_poly = geometric_polynomials(*GEOMETRY[case["geometry"]])
        for (window, target), fields in sorted(records.items()):
            if target != stream:
                continue
            k = (window - case["first_check"]) // STEP
            delay_bound = (Fraction(1, 1 << 40) + k * Fraction(1, 1 << 56) + Fraction(k * k, 2) / (1 << 88)
                           + Fraction(k ** 3, 6) / (1 << 118) + Fraction(1, 1 << 40))
            phase_bound = (Fraction(1, 1 << 49) + k * Fraction(1, 1 << 52) + Fraction(k * k, 2) / (1 << 80)
                           + Fraction(k ** 3, 6) / (1 << 114) + Fraction(1, 1 << 32))
            delay_error = abs(Fraction(to_signed(fields[1], DELAY_BITS), 1 << 40) - polynomial(delay_poly, k))
            phase_diff = Fraction(fields[3], 1 << 32) - polynomial(phase_poly, k)
            phase_error = abs(phase_diff - math.floor(phase_diff + Fraction(1, 2)))
            worst_delay = max(worst_delay, delay_error)
            worst_phase = max(worst_phase, phase_error)
            if delay_error > delay_bound or phase_error > phase_bound:
                ok = False
                print(f"  stream {stream} step {k}: delay error {float(delay_error):.3e} "
                      f"(bound {float(delay_bound):.3e}), phase error {float(phase_error):.3e} "
                      f"(bound {float(phase_bound):.3e})")
    print(f"  worst delay error {float(worst_delay):.3e} samples (specification 7e-10 plus 2^-40 "
          f"truncation), worst phase error {float(worst_phase):.3e} turn (specification 1.3e-8 plus 2^-32)")
    return ok


def check(name, output_path):
    case = build_case(name)
    records, (written, unstable) = read_output(output_path)
    ok = True
    if unstable:
        print(f"  {unstable} cycles showed a record change inside its window")
        ok = False
    expected_count = (case["windows"] - 1) // case["sample_every"] + 1
    if written != expected_count or len(records) != expected_count * case["streams"]:
        print(f"  expected {expected_count} windows, got {written} ({len(records)} records)")
        ok = False
    if case["fast"]:
        sampled = {(case["first_check"] + index * STEP, stream)
                   for index in range(0, case["windows"], case["sample_every"])
                   for stream in range(case["streams"])}
        if set(records) != sampled:
            print(f"  the sampled steps differ from the {len(sampled)} expected")
            ok = False
        mismatches = 0
        for (window, stream), fields in records.items():
            k = (window - case["first_check"]) // STEP
            bank = switch_for_step(case["events"], stream, window).next
            want = (window,) + record_after(bank, k)
            if fields != want:
                mismatches += 1
                if mismatches <= 5:
                    print(f"  stream {stream} step {k}: got {fields}, want {want}")
        print(f"  {len(records)} sampled records compared exactly, {mismatches} mismatches")
        ok = ok and mismatches == 0
        if "_sat_" in name:
            limit = (1 << (DELAY_BITS - 1)) - 1
            saturated = sum(1 for fields in records.values()
                            if to_signed(fields[1], DELAY_BITS) in (limit, -limit))
            print(f"  {saturated} sampled records at the delay limit")
            ok = ok and saturated > 0
        else:
            ok = check_bounds(case, records) and ok
    else:
        expected = expected_records(case["events"], case["first_check"], case["windows"], case["jumps"])
        after_jump = set()
        for _, target in case["jumps"]:
            after_jump |= {shown_start(target), shown_start(target) + STEP}
        mismatches = 0
        nonzero = 0
        for key, want in expected.items():
            got = records.get(key)
            if want[1:] != (0, 0, 0, 0):
                nonzero += 1
            if key[0] in after_jump and got is not None and want[1:] == (0, 0, 0, 0):
                # The records in flight at a jump may keep an old start, and must be zero
                if got[1:] != want[1:]:
                    mismatches += 1
                    print(f"  step {key[0]:#x} stream {key[1]} after a jump: got {got}, want zero fields")
                continue
            if got != want:
                mismatches += 1
                if mismatches <= 5:
                    print(f"  step {key[0]:#x} stream {key[1]}: got {got}, want {want}")
        print(f"  {len(expected)} records compared, {nonzero} of them active, {mismatches} mismatches")
        ok = ok and mismatches == 0 and nonzero > 0
    print(f"TEST model_eval_{name} {'PASS' if ok else 'FAIL'}")
    return ok


def run(binary, workdir, name):
    """Generate, simulate and check one case, and print its one TEST line."""
    stimulus = os.path.join(workdir, f"{name}.stim")
    output = os.path.join(workdir, f"{name}.out")
    write_stimulus(name, stimulus)
    if os.path.exists(output):
        os.remove(output)
    started = time.monotonic()
    result = subprocess.run([binary, f"+stim={stimulus}", f"+out={output}"], check=False)
    print(f"  simulation took {time.monotonic() - started:.1f} s and returned {result.returncode}")
    if result.returncode != 0:
        print(f"TEST model_eval_{name} FAIL")
        return False
    try:
        return check(name, output)
    except (OSError, ValueError) as error:
        print(f"  {error}")
        print(f"TEST model_eval_{name} FAIL")
        return False


def main():
    sys.stdout.reconfigure(line_buffering=True)
    parser = argparse.ArgumentParser(description=__doc__)
    subparsers = parser.add_subparsers(dest="action", required=True)
    gen = subparsers.add_parser("gen")
    gen.add_argument("case", choices=list(CASES))
    gen.add_argument("path")
    checker = subparsers.add_parser("check")
    checker.add_argument("case", choices=list(CASES))
    checker.add_argument("path")
    runner = subparsers.add_parser("run")
    runner.add_argument("binary")
    runner.add_argument("workdir")
    runner.add_argument("cases", nargs="+", choices=list(CASES))
    args = parser.parse_args()
    if args.action == "gen":
        write_stimulus(args.case, args.path)
        return 0
    if args.action == "check":
        try:
            return 0 if check(args.case, args.path) else 1
        except (OSError, ValueError) as error:
            print(f"  {error}")
            print(f"TEST model_eval_{args.case} FAIL")
            return 1
    results = [run(args.binary, args.workdir, name) for name in args.cases]
    print(f"model_eval_ref: {sum(results)} of {len(results)} cases passed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
