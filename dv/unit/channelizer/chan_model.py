"""Polyphase front end and FFT reference, written from the numeric specification."""

import numpy as np

TAPS = 8
COEF_SHIFT = 16
WIDTH = 18
LIMIT = (1 << (WIDTH - 1)) - 1
TABLE_POINTS = 8192
TWIDDLE_SHIFT = 17
REFILL_FRAMES = 7


def rnd(value, shift):
    """Round half up and drop shift bits."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, limit=LIMIT):
    """Symmetric saturation, and whether any value was clipped."""
    clipped = np.clip(value, -limit, limit)
    return clipped, bool(np.any(clipped != value))


def round_away(value):
    return (np.sign(value) * np.floor(np.abs(value) + 0.5)).astype(np.int64)


def twiddle_table():
    angle = 2.0 * np.pi * np.arange(TABLE_POINTS) / TABLE_POINTS
    cos_table, _ = sat(round_away((1 << TWIDDLE_SHIFT) * np.cos(angle)))
    sin_table, _ = sat(round_away((1 << TWIDDLE_SHIFT) * np.sin(angle)))
    return cos_table, sin_table


COS_TABLE, SIN_TABLE = twiddle_table()


def bitrev(values, bits):
    result = np.zeros_like(values)
    for bit in range(bits):
        result |= ((values >> bit) & 1) << (bits - 1 - bit)
    return result


class Fft:
    """In-place radix-2^2 FFT exactly as the specification writes it."""

    def __init__(self, log2n, schedule):
        self.log2n = log2n
        self.schedule = schedule
        self.overflow = False

    def scale(self, span):
        stage = 13 - int(np.log2(span))
        return (self.schedule >> (stage - 1)) & 1

    def bf(self, re, im, span):
        shift = self.scale(span)
        re, flag_re = sat(rnd(re, shift))
        im, flag_im = sat(rnd(im, shift))
        self.overflow |= flag_re or flag_im
        return re, im

    def tw(self, re, im, index):
        index = np.broadcast_to(index, re.shape)
        cos_value = COS_TABLE[index]
        sin_value = SIN_TABLE[index]
        raw_re = rnd(re * cos_value + im * sin_value, TWIDDLE_SHIFT)
        raw_im = rnd(im * cos_value - re * sin_value, TWIDDLE_SHIFT)
        unit = index == 0
        clipped = (np.abs(raw_re) > LIMIT) | (np.abs(raw_im) > LIMIT)
        self.overflow |= bool(np.any(clipped & ~unit))
        out_re = np.where(unit, re, np.clip(raw_re, -LIMIT, LIMIT))
        out_im = np.where(unit, im, np.clip(raw_im, -LIMIT, LIMIT))
        return out_re, out_im

    def run(self, re, im):
        points = 1 << self.log2n
        re = re.astype(np.int64).copy()
        im = im.astype(np.int64).copy()

        # Leading radix-2 stage for odd lengths
        if self.log2n % 2 == 1:
            half = points // 2
            u_re, u_im, v_re, v_im = re[:half], im[:half], re[half:], im[half:]
            s_re, s_im = self.bf(u_re + v_re, u_im + v_im, half)
            d_re, d_im = self.bf(u_re - v_re, u_im - v_im, half)
            d_re, d_im = self.tw(d_re, d_im, np.arange(half) * (TABLE_POINTS // points))
            re = np.concatenate([s_re, d_re])
            im = np.concatenate([s_im, d_im])

        # Radix-2^2 stage pairs
        block = 1 << (2 * (self.log2n // 2))
        while block >= 4:
            quarter = block // 4
            shape = (points // block, 4, quarter)
            br = re.reshape(shape)
            bi = im.reshape(shape)
            t0 = self.bf(br[:, 0] + br[:, 2], bi[:, 0] + bi[:, 2], block // 2)
            t2 = self.bf(br[:, 0] - br[:, 2], bi[:, 0] - bi[:, 2], block // 2)
            t1 = self.bf(br[:, 1] + br[:, 3], bi[:, 1] + bi[:, 3], block // 2)
            t3 = self.bf(br[:, 1] - br[:, 3], bi[:, 1] - bi[:, 3], block // 2)
            t3j = (t3[1], -t3[0])
            n = np.arange(quarter)
            step = TABLE_POINTS // block
            o0 = self.bf(t0[0] + t1[0], t0[1] + t1[1], quarter)
            o1 = self.tw(*self.bf(t0[0] - t1[0], t0[1] - t1[1], quarter), 2 * n * step)
            o2 = self.tw(*self.bf(t2[0] + t3j[0], t2[1] + t3j[1], quarter), n * step)
            o3 = self.tw(*self.bf(t2[0] - t3j[0], t2[1] - t3j[1], quarter), 3 * n * step)
            re = np.stack([o0[0], o1[0], o2[0], o3[0]], axis=1).reshape(points)
            im = np.stack([o0[1], o1[1], o2[1], o3[1]], axis=1).reshape(points)
            block //= 4

        order = bitrev(np.arange(points), self.log2n)
        return re[order], im[order]


def kept_bins(points):
    channels = np.arange(7 * points // 8)
    return (channels - 7 * points // 16) % points


def pfb_frame(proto, samples_re, samples_im, first_count, start, frame, points, max_points):
    """Branch outputs of one frame and whether the sum saturated."""
    stride = max_points // points
    branch = np.arange(points)
    acc_re = np.zeros(points, dtype=np.int64)
    acc_im = np.zeros(points, dtype=np.int64)
    for tap in range(TAPS):
        count = (frame - 7 + tap) * points + branch
        live = count >= start
        offset = np.clip(count - first_count, 0, len(samples_re) - 1)
        coef = proto[tap * max_points + branch * stride]
        acc_re += np.where(live, coef * samples_re[offset], 0)
        acc_im += np.where(live, coef * samples_im[offset], 0)
    out_re, flag_re = sat(rnd(acc_re, COEF_SHIFT))
    out_im, flag_im = sat(rnd(acc_im, COEF_SHIFT))
    return out_re, out_im, flag_re or flag_im


def expected_frames(stim, segments):
    """Kept channels and flags of each frame, in order.

    A segment is a start count, a length, a number of frames and a scaling
    schedule. Terms and sample flags from before the segment start do not count."""
    max_points = 1 << stim["max_log2n"]
    first_count = stim["first_count"]
    flags = stim["flags"]
    result = []
    for segment in segments:
        start = segment["at"]
        log2n = segment["log2n"]
        points = 1 << log2n
        first_frame = start // points
        for frame in range(first_frame, first_frame + segment["frames"]):
            v_re, v_im, pfb_overflow = pfb_frame(stim["proto"], stim["re"], stim["im"], first_count,
                                                 start, frame, points, max_points)
            fft = Fft(log2n, segment["scale"])
            x_re, x_im = fft.run(v_re, v_im)
            bins = kept_bins(points)
            low = max(start, (frame - 7) * points) - first_count
            high = (frame + 1) * points - first_count
            window = flags[low:high]
            frame_flags = 0
            if frame - first_frame < REFILL_FRAMES:
                frame_flags |= 1
            if np.any(window & 1):
                frame_flags |= 2
            if np.any(window & 2):
                frame_flags |= 4
            if pfb_overflow or fft.overflow:
                frame_flags |= 8
            result.append({
                "frame": frame,
                "points": points,
                "segment": segment,
                "index": (frame * points) % 8192,
                "flags": frame_flags,
                "re": x_re[bins],
                "im": x_im[bins],
            })
    return result


def requantize(x_re, x_im, gain_re, gain_im):
    """Channel stage product, rounded to 8+8 and 4+4, and the 8+8 saturation."""
    z_re = x_re * gain_re - x_im * gain_im
    z_im = x_re * gain_im + x_im * gain_re
    c8_re, clip_re = np.clip(rnd(z_re, 18), -127, 127), np.abs(rnd(z_re, 18)) > 127
    c8_im, clip_im = np.clip(rnd(z_im, 18), -127, 127), np.abs(rnd(z_im, 18)) > 127
    c4_re = np.clip(rnd(z_re, 22), -7, 7)
    c4_im = np.clip(rnd(z_im, 22), -7, 7)
    return c8_re, c8_im, c4_re, c4_im, clip_re | clip_im


def chunk_marks(frame_count, points):
    """Chunk index, first and last mark of every kept channel of one frame."""
    channels = np.arange(7 * points // 8)
    if points == 256:
        index = np.full(channels.shape, (frame_count - frame_count % 512) % 8192)
        even = frame_count % 512 == 0
        first = (channels == 0) & even
        last = (channels == 223) & (not even)
    else:
        index = (frame_count + 512 * (channels // 448)) % 8192
        first = channels % 448 == 0
        last = channels % 448 == 447
    return index, first, last
