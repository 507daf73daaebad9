#!/usr/bin/env python3
# Reference model checks against numpy and exact integers

import sys
from pathlib import Path

import numpy as np


def report(name, ok, detail):
    print(f"  {detail}")
    print(f"TEST {name} {'PASS' if ok else 'FAIL'}")
    return ok


def read_lines(path):
    if not path.exists():
        raise FileNotFoundError(f"{path} is missing")
    return path.read_text().split("\n")


def check_fft(dump_dir):
    lines = read_lines(dump_dir / "fft_cases.txt")
    position = 0
    cases = 0
    ok = True
    worst_rms = 0.0
    worst_max = 0.0
    while position < len(lines) and lines[position].startswith("case"):
        _, m, scale = lines[position].split()
        m, scale = int(m), int(scale)
        n = 1 << m
        data = np.array([[int(v) for v in line.split()] for line in lines[position + 1:position + 1 + n]])
        x = data[:, 0] + 1j * data[:, 1]
        overflow = int(lines[position + 1 + n].split()[1])
        out = np.array([[int(v) for v in line.split()]
                        for line in lines[position + 2 + n:position + 2 + 2 * n]])
        y = out[:, 0] + 1j * out[:, 1]
        position += 2 + 2 * n

        # Scale numpy by the active stages' scaling bits
        shifts = sum((scale >> bit) & 1 for bit in range(13 - m, 13))
        expected = np.fft.fft(x) / 2.0 ** shifts
        peak = np.max(np.maximum(np.abs(expected.real), np.abs(expected.imag)))
        cases += 1
        if peak > 2 ** 17:
            # Saturation is certain, so only the flag is checked
            if not overflow:
                ok = False
                print(f"  m {m} scale {scale:#x}: output peak {peak:.0f} but no overflow flag")
            continue
        error = y - expected
        rms = np.sqrt(np.mean(np.abs(error) ** 2))
        largest = np.max(np.abs(error))
        worst_rms = max(worst_rms, rms)
        worst_max = max(worst_max, largest)
        # Rounding noise is about one LSB, so a wrong twiddle, order or scale shows as thousands
        if rms > 2.0 or largest > 12.0:
            ok = False
            print(f"  m {m} scale {scale:#x}: error rms {rms:.3f} max {largest:.3f} LSB")
        if overflow and peak < 2 ** 15 and np.max(np.abs(x)) < 2 ** 16:
            ok = False
            print(f"  m {m} scale {scale:#x}: overflow flagged with output peak {peak:.0f}")
    if cases != 24:
        ok = False
    return report("refmodel_fft_numpy", ok,
                  f"{cases} FFT cases, worst error rms {worst_rms:.3f} max {worst_max:.3f} LSB")


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def binomial(k, i):
    result = 1
    for j in range(i):
        result = result * (k - j) // (j + 1)
    return result


def closed_form(delay_diff, phase_diff, k):
    a = [delay_diff[0] << 78, delay_diff[1] << 62, delay_diff[2] << 30, delay_diff[3]]
    b = [(phase_diff[0] & ((1 << 48) - 1)) << 65, phase_diff[1] << 62, phase_diff[2] << 34,
         phase_diff[3]]
    a0 = wrap_signed(sum(binomial(k, i) * a[i] for i in range(4)), 144)
    a1 = wrap_signed(sum(binomial(k, i) * a[i + 1] for i in range(3)), 144)
    b0 = sum(binomial(k, i) * b[i] for i in range(4)) % (1 << 113)
    b1 = wrap_signed(sum(binomial(k, i) * b[i + 1] for i in range(3)), 120)
    limit = (1 << 55) - 1
    delay = max(-limit, min(limit, a0 >> 77))
    delay_inc = wrap_signed(a1 >> 83, 48)
    phase = b0 >> 81
    phase_inc = (b1 >> 87) % (1 << 32)
    return delay, delay_inc, phase, phase_inc


def check_model(dump_dir):
    lines = read_lines(dump_dir / "model_cases.txt")
    ok = True
    records = 0
    segments = 0
    delay_diff = phase_diff = None
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "segment":
            values = [int(v) for v in fields[1:]]
            delay_diff = [wrap_signed(v, 48) for v in values[:4]]
            phase_diff = [wrap_signed(v, 48) for v in values[4:]]
            segments += 1
            continue
        k, delay, delay_inc, phase, phase_inc = (int(v) for v in fields)
        expected = closed_form(delay_diff, phase_diff, k)
        seen = (delay, wrap_signed(delay_inc, 48), phase % (1 << 32), phase_inc % (1 << 32))
        records += 1
        if seen != expected:
            if ok:
                print(f"  segment {segments - 1} step {k}: seen {seen}, expected {expected}")
            ok = False
    if segments != 3 or records < 600:
        ok = False
    return report("refmodel_model_closed_form", ok,
                  f"{segments} segments, {records} step records against the closed form")


def round_away(values):
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


def lfsr_states(seed, count):
    states = np.empty(count, dtype=np.int64)
    state = seed
    for i in range(count):
        states[i] = state
        feedback = ((state >> 31) ^ (state >> 21) ^ (state >> 1) ^ state) & 1
        state = ((state << 1) & 0xFFFFFFFF) | feedback
    return states


def interpolate(coef, inputs, n, dint, dfrac):
    """y(n) = sat16(rnd(sum_i h[dfrac][i] x[n - dint - 12 + i], 6)), with the fill of its taps"""
    acc_re = acc_im = 0
    fill = False
    for i in range(24):
        re, im, filled = inputs.get(n - dint - 12 + i, (0, 0, True))
        h = coef[dfrac * 24 + i]
        acc_re += h * re
        acc_im += h * im
        fill = fill or filled
    limit = 2 ** 15 - 1
    y_re = max(-limit, min(limit, (acc_re + 32) >> 6))
    y_im = max(-limit, min(limit, (acc_im + 32) >> 6))
    return y_re, y_im, fill


def check_interp(dump_dir):
    lines = read_lines(dump_dir / "interp.txt")
    coef = {}
    inputs = [{} for _ in range(4)]
    outputs = []
    segments = {}
    errors = None
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "h":
            coef[int(fields[1])] = int(fields[2])
        elif fields[0] == "x":
            inputs[int(fields[2])][int(fields[1])] = (int(fields[3]), int(fields[4]),
                                                      fields[5] == "1")
        elif fields[0] == "segment":
            segments[int(fields[1])] = (int(fields[2]), [wrap_signed(int(v), 48) for v in fields[3:7]])
        elif fields[0] == "y":
            outputs.append([int(v) for v in fields[1:]])
        elif fields[0] == "errors":
            errors = int(fields[1])
    ok = len(coef) == 1024 * 24 and len(segments) == 4 and len(outputs) > 4 * 8000 and errors == 0
    wrong = 0
    phases = set()
    filled = 0
    up = down = 0
    previous = {}
    for stream, n, dint_seen, dfrac_seen, re, im, fill, delay in outputs:
        # Delay of output n from the exact closed form of its step
        start, delay_diff = segments[stream]
        k = (n - start) // 64
        step_delay, step_inc, _, _ = closed_form(delay_diff, [0, 0, 0, 0], k)
        d = step_delay + (n - start - 64 * k) * step_inc
        dint = max(-128, min(127, d >> 40))
        dfrac = (d >> 30) & 1023
        y_re, y_im, y_fill = interpolate(coef, inputs[stream], n, dint, dfrac)
        phases.add(dfrac)
        filled += y_fill
        if stream in previous:
            up += dint > previous[stream]
            down += dint < previous[stream]
        previous[stream] = dint
        if (dint_seen, dfrac_seen, re, im, fill, delay) != (dint, dfrac, y_re, y_im, int(y_fill), 0):
            if wrong < 5:
                print(f"  stream {stream} output {n}: seen dint {dint_seen} dfrac {dfrac_seen} "
                      f"({re}, {im}) fill {fill} delay {delay}, expected dint {dint} dfrac {dfrac} "
                      f"({y_re}, {y_im}) fill {int(y_fill)}")
            wrong += 1
    # The case must cross integers both ways, use every phase and see the filled burst
    if wrong or up == 0 or down == 0 or len(phases) < 1024 or filled < 4 * 26:
        ok = False
    return report("refmodel_interp_numpy", ok,
                  f"{len(outputs)} outputs against the interpolator equation, {wrong} differ, "
                  f"{up} upward and {down} downward integer steps, {len(phases)} phases, "
                  f"{filled} fill-flagged")


def check_chain(dump_dir):
    lines = read_lines(dump_dir / "chain.txt")
    prototype = np.zeros((8, 8192), dtype=np.int64)
    gains = np.zeros(448, dtype=complex)
    coef = {}
    inputs = {}
    rotated = {}
    chunks = []
    streams = []
    config = None
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        tag = fields[0]
        if tag == "x":
            inputs[int(fields[1])] = (int(fields[2]), int(fields[3]))
        elif tag == "r":
            rotated[int(fields[1])] = (int(fields[2]), int(fields[3]))
        elif tag == "c":
            chunks[-1][2].append(int(fields[1]) + 1j * int(fields[2]))
        elif tag == "p":
            prototype[int(fields[1]), int(fields[2])] = int(fields[3])
        elif tag == "h":
            coef[int(fields[1])] = int(fields[2])
        elif tag == "g":
            gains[int(fields[1])] = int(fields[2]) + 1j * int(fields[3])
        elif tag == "chunk":
            chunks.append((int(fields[2]), int(fields[3]), []))
            streams.append(int(fields[1]))
        elif tag == "config":
            config = [int(v) for v in fields[1:]]
        elif tag == "requant_sat":
            errors = int(fields[5])
    start, log2n, delay0, phase0, phase1, dither, scale = config
    n = 1 << log2n
    stride = 8192 // n
    frames = 20

    # Resampler at a constant delay, 40 fraction bits
    dint = (2 * delay0) >> 40
    dfrac = ((2 * delay0) >> 30) & 1023
    counts = np.arange(start, start + frames * n)
    present = {c: (v[0], v[1], False) for c, v in inputs.items()}
    resampled = [interpolate(coef, present, int(c), dint, dfrac) for c in counts]
    x_re = np.array([v[0] for v in resampled], dtype=np.int64)
    x_im = np.array([v[1] for v in resampled], dtype=np.int64)

    # Rotator phase from the exact linear phase model
    b0 = (phase0 % (1 << 48)) << 65
    b1 = wrap_signed(phase1, 48) << 62
    phase_inc = (b1 >> 87) % (1 << 32)
    theta = np.empty(len(counts), dtype=np.int64)
    for i in range(len(counts)):
        step = i // 64
        phase = ((b0 + step * b1) % (1 << 113)) >> 81
        theta[i] = (phase + (i - 64 * step) * phase_inc) % (1 << 32)
    quarter = round_away((2 ** 17 - 1) * np.sin(2 * np.pi * (np.arange(1024) + 0.5) / 4096))
    quarter = quarter.astype(np.int64)

    ok = len(chunks) == 2 * frames and errors == 0 and len(coef) == 1024 * 24
    details = []
    for stream, bits in ((1, 8), (0, 4)):
        # Dither from the stream's own LFSR seed
        dither_bits = (lfsr_states(0xACE10000 | stream, len(counts)) & 0xFFFFF) if dither else 0
        address = ((theta + dither_bits) % (1 << 32)) >> 20
        index = address & 1023
        quadrant = address >> 10
        q_i = quarter[index]
        q_r = quarter[1023 - index]
        sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [q_i, q_r, -q_i], -q_r)
        cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [q_r, -q_i, -q_r], q_i)
        limit16 = 2 ** 15 - 1
        y_re = np.clip((x_re * cosine - x_im * sine + 2 ** 16) >> 17, -limit16, limit16)
        y_im = np.clip((x_re * sine + x_im * cosine + 2 ** 16) >> 17, -limit16, limit16)

        # Resampler and rotator outputs of stream 1 are bit-exact
        if stream == 1:
            seen_rotated = np.array([rotated.get(c, (0, 0)) for c in counts], dtype=np.int64)
            wrong = (seen_rotated[:, 0] != y_re) | (seen_rotated[:, 1] != y_im)
            if np.any(wrong):
                ok = False
                first = int(np.argmax(wrong))
                print(f"  {int(np.sum(wrong))} rotator outputs differ, first at count "
                      f"{counts[first]}: seen {tuple(seen_rotated[first])}, "
                      f"expected ({y_re[first]}, {y_im[first]})")

        # Polyphase front end, terms before the start are zero
        stream_chunks = [chunk for chunk, owner in zip(chunks, streams) if owner == stream]
        shift = 18 if bits == 8 else 22
        limit = 2 ** (bits - 1) - 1
        worst = 0.0
        exact = 0
        total = 0
        outside = 0
        limit18 = 2 ** 17 - 1
        for frame in range(frames):
            v_re = np.zeros(n, dtype=np.int64)
            v_im = np.zeros(n, dtype=np.int64)
            for k in range(8):
                offset = (frame - 7 + k) * n
                if offset < 0:
                    continue
                taps = prototype[k, np.arange(n) * stride]
                v_re += taps * y_re[offset:offset + n]
                v_im += taps * y_im[offset:offset + n]
            v = (np.clip((v_re + 2 ** 15) >> 16, -limit18, limit18)
                 + 1j * np.clip((v_im + 2 ** 15) >> 16, -limit18, limit18))
            spectrum = np.fft.fft(v) / 2.0 ** log2n
            kept = np.arange(7 * n // 8)
            z = spectrum[(kept - 7 * n // 16) % n] * gains[:len(kept)] / 2.0 ** shift
            expected = np.clip(z.real, -limit, limit) + 1j * np.clip(z.imag, -limit, limit)
            if frame >= len(stream_chunks):
                ok = False
                print(f"  stream {stream} frame {frame} missing")
                continue
            timestamp, flags, seen = stream_chunks[frame]
            if timestamp != start + frame * n or flags != (1 if frame < 7 else 0) or len(seen) != 448:
                ok = False
                print(f"  stream {stream} frame {frame}: timestamp {timestamp} flags {flags} "
                      f"channels {len(seen)}")
                continue
            seen = np.array(seen)

            # Allow the 8 LSB worst FFT error of the FFT check, scaled by each channel's gain
            allowance = 0.5 + 8.0 * np.abs(gains[:len(kept)]) / 2.0 ** shift
            difference = np.maximum(np.abs(seen.real - expected.real),
                                    np.abs(seen.imag - expected.imag))
            worst = max(worst, float(np.max(difference)))
            outside += int(np.sum(difference > allowance))
            rounded = (np.clip(np.floor(z.real + 0.5), -limit, limit)
                       + 1j * np.clip(np.floor(z.imag + 0.5), -limit, limit))
            exact += int(np.sum(rounded == seen))
            total += len(seen)
        if outside or exact < 0.8 * max(total, 1):
            ok = False
        details.append(f"stream {stream} in {bits}+{bits}: {exact} of {total} channels equal to "
                       f"the numpy rounding, worst difference {worst:.3f} LSB, "
                       f"{outside} outside the allowance")
    return report("refmodel_chain_numpy", ok, "\n  ".join(details))


def check_tables(dump_dir):
    lines = read_lines(dump_dir / "tables.txt")
    quarter = {}
    twiddle = {}
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "q":
            quarter[int(fields[1])] = int(fields[2])
        elif fields[0] == "t":
            twiddle[int(fields[1])] = (int(fields[2]), int(fields[3]))
    ok = len(quarter) == 1024 and len(twiddle) == 8192

    i = np.arange(1024)
    raw_q = (2 ** 17 - 1) * np.sin(2 * np.pi * (i + 0.5) / 4096)
    expected_q = round_away(raw_q).astype(int)
    e = np.arange(8192)
    raw_c = 2 ** 17 * np.cos(2 * np.pi * e / 8192)
    raw_s = 2 ** 17 * np.sin(2 * np.pi * e / 8192)
    expected_c = np.clip(round_away(raw_c), -(2 ** 17 - 1), 2 ** 17 - 1).astype(int)
    expected_s = np.clip(round_away(raw_s), -(2 ** 17 - 1), 2 ** 17 - 1).astype(int)
    if ok:
        bad_q = [j for j in range(1024) if quarter[j] != expected_q[j]]
        bad_t = [j for j in range(8192) if twiddle[j] != (expected_c[j], expected_s[j])]
        if bad_q or bad_t:
            ok = False
            print(f"  {len(bad_q)} sine and {len(bad_t)} twiddle entries differ from numpy")

    # Entries near a rounding tie would depend on the math library
    margin = min(np.min(np.abs(np.abs(raw_q % 1) - 0.5)),
                 np.min(np.abs(np.abs(raw_c % 1) - 0.5)),
                 np.min(np.abs(np.abs(raw_s % 1) - 0.5)))
    if margin < 1e-6:
        ok = False
    return report("refmodel_tables", ok,
                  f"sine and twiddle tables against numpy, closest rounding tie {margin:.2e}")


def main():
    dump_dir = Path(sys.argv[1] if len(sys.argv) > 1 else "build/refmodel")
    results = []
    for name, check in (("refmodel_fft_numpy", check_fft),
                        ("refmodel_model_closed_form", check_model),
                        ("refmodel_tables", check_tables),
                        ("refmodel_chain_numpy", check_chain),
                        ("refmodel_interp_numpy", check_interp)):
        print(f"refmodel: {name}")
        try:
            results.append(check(dump_dir))
        except (OSError, ValueError, IndexError, TypeError, KeyError) as error:
            print(f"  {error}")
            print(f"TEST {name} FAIL")
            results.append(False)
    print(f"refmodel: {sum(results)} of {len(results)} Python checks passed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
