"""Bit-accurate frame model of the channelizer: filter bank, FFT, bin selection and AGC."""

import math

import numpy as np

NUM_BRANCHES = 64
ADVANCE = 32
NUM_TAPS = 12
PROTO_TAPS = NUM_BRANCHES * NUM_TAPS
NUM_CARRIERS = 35
MAX_ANT = 4
BRANCH_SHIFT = 15
BRANCH_W = 18
TWIDDLE_ONE = 16384
TWIDDLE_FRAC = 14
GAIN_STEPS = 12
MID_SHIFT = 7
MID_W = 16
OUT_SHIFT = 19
OUT_W = 12


def round_shift(value, shift):
    """Round half up, then drop shift bits (arithmetic)."""
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    clipped = (value < low) | (value > high)
    return np.clip(value, low, high), clipped


def check_width(value, width, what):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if np.any(value < low) or np.any(value > high):
        raise AssertionError(f"{what} exceeds {width} bits")


# FILTER BANK

def branch_outputs(samples, proto, num_frames):
    """Branch sums v[m, p] of frames 0..num_frames-1, complex int, rounded and saturated.

    samples: complex128 array of integer I/Q values, index n = accepted sample n.
    Frame m ends with sample 32m + 31, and branch p sums proto[p + 64q] * x[32m + 31 - p - 64q].
    """
    proto = np.asarray(proto, dtype=np.int64)
    re = np.concatenate([np.zeros(PROTO_TAPS, np.int64), np.real(samples).astype(np.int64)])
    im = np.concatenate([np.zeros(PROTO_TAPS, np.int64), np.imag(samples).astype(np.int64)])
    frames = np.arange(num_frames)[:, None, None]
    taps = np.arange(NUM_TAPS)[None, :, None]
    branches = np.arange(NUM_BRANCHES)[None, None, :]
    index = ADVANCE * frames + (ADVANCE - 1) - branches - NUM_BRANCHES * taps + PROTO_TAPS
    coef = proto.reshape(NUM_TAPS, NUM_BRANCHES)[None, :, :]
    acc_re = (re[index] * coef).sum(axis=1)
    acc_im = (im[index] * coef).sum(axis=1)
    v_re, _ = saturate(round_shift(acc_re, BRANCH_SHIFT), BRANCH_W)
    v_im, _ = saturate(round_shift(acc_im, BRANCH_SHIFT), BRANCH_W)
    return v_re, v_im


def fft_inputs(v_re, v_im):
    """FFT input j of frame m is branch (32 * (m mod 2) - j) mod 64."""
    num_frames = v_re.shape[0]
    j = np.arange(NUM_BRANCHES)[None, :]
    parity = (np.arange(num_frames) % 2)[:, None]
    branch = (ADVANCE * parity - j) % NUM_BRANCHES
    rows = np.arange(num_frames)[:, None]
    return v_re[rows, branch], v_im[rows, branch]


# FFT

def twiddle(exponent, size):
    angle = 2.0 * math.pi * exponent / size
    re = math.floor(TWIDDLE_ONE * math.cos(angle) + 0.5)
    im = math.floor(-TWIDDLE_ONE * math.sin(angle) + 0.5)
    return re, im


def r22_stream(re, im, width):
    """Radix-2^2 decimation in frequency over the last axis, output in stream order.

    width is the word width of the input; butterflies grow one bit each and are exact,
    twiddle products are rounded by 14 bits and saturated to the width they come in at.
    """
    size = re.shape[-1]
    if size == 1:
        return re, im
    half = size // 2
    quarter = size // 4

    # BF2I
    h_re = [re[:, :half] + re[:, half:], re[:, :half] - re[:, half:]]
    h_im = [im[:, :half] + im[:, half:], im[:, :half] - im[:, half:]]
    for part in (0, 1):
        check_width(h_re[part], width + 1, "BF2I")
        check_width(h_im[part], width + 1, "BF2I")

    # BF2II, -j on the later input of the odd half
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    for k1 in (0, 1):
        a_re, a_im = h_re[k1][:, :quarter], h_im[k1][:, :quarter]
        b_re, b_im = h_re[k1][:, quarter:], h_im[k1][:, quarter:]
        if k1:
            b_re, b_im = b_im, -b_re
        for k2, sign in ((0, 1), (1, -1)):
            start = k1 * half + k2 * quarter
            out_re[:, start:start + quarter] = a_re + sign * b_re
            out_im[:, start:start + quarter] = a_im + sign * b_im
    width += 2
    check_width(out_re, width, "BF2II")
    check_width(out_im, width, "BF2II")

    # twiddles W_size^(n * (k1 + 2 k2)) for quarter (k1, k2)
    if quarter > 1:
        for k1 in (0, 1):
            for k2 in (0, 1):
                start = k1 * half + k2 * quarter
                for n in range(quarter):
                    w_re, w_im = twiddle(n * (k1 + 2 * k2), size)
                    col = start + n
                    x_re = out_re[:, col].copy()
                    x_im = out_im[:, col].copy()
                    p_re = round_shift(x_re * w_re - x_im * w_im, TWIDDLE_FRAC)
                    p_im = round_shift(x_re * w_im + x_im * w_re, TWIDDLE_FRAC)
                    out_re[:, col], _ = saturate(p_re, width)
                    out_im[:, col], _ = saturate(p_im, width)

    # next level on each quarter
    result_re = np.empty_like(re)
    result_im = np.empty_like(im)
    for q in range(4):
        block = slice(q * quarter, (q + 1) * quarter)
        sub_re, sub_im = r22_stream(out_re[:, block], out_im[:, block], width)
        result_re[:, block] = sub_re
        result_im[:, block] = sub_im
    return result_re, result_im


def bit_reverse(value, bits):
    return int(f"{value:0{bits}b}"[::-1], 2)


def bank_bins(samples, proto, num_frames):
    """Bins X[m, k] of every frame, natural bin order, as int64 I and Q."""
    v_re, v_im = branch_outputs(samples, proto, num_frames)
    u_re, u_im = fft_inputs(v_re, v_im)
    s_re, s_im = r22_stream(u_re, u_im, BRANCH_W)
    order = [bit_reverse(k, 6) for k in range(NUM_BRANCHES)]
    return s_re[:, order], s_im[:, order]


# AGC

def mantissa(rem):
    return math.floor(32768 * 2.0 ** (rem / 12) + 0.5)


def agc(value, gain):
    """One component through the gain 2^(gain/12); returns (sample, clipped)."""
    shift, rem = divmod(int(gain), GAIN_STEPS)
    mid, clip_mid = saturate(round_shift(np.int64(value) << shift, MID_SHIFT), MID_W)
    out, clip_out = saturate(round_shift(mid * mantissa(rem), OUT_SHIFT), OUT_W)
    return int(out), bool(clip_mid or clip_out)


# CARRIER WORDS

RELEASE_SLOT = 3  # strobe that ends the hold of a disabled carrier's bin


class CarrierState:
    """Per-carrier settings, latched bin and gain as the channelizer holds them."""

    def __init__(self, settings):
        self.enable = [s[0] for s in settings]
        self.setting_bin = [s[1] for s in settings]
        self.bin = list(self.setting_bin)
        self.gain = [0] * NUM_CARRIERS
        # A disabled carrier's bin follows its setting from a reset. After a disable the old
        # bin is held from the boundary strobe to the carrier's strobe for slot 3.
        self.follow = [not e for e in self.enable]
        self.hold = [False] * NUM_CARRIERS

    def set(self, carrier, enable, bin_):
        if self.follow[carrier] and not self.enable[carrier]:
            self.bin[carrier] = bin_
        self.enable[carrier] = enable
        self.setting_bin[carrier] = bin_
        if enable:
            self.follow[carrier] = False
            self.hold[carrier] = False

    def strobe(self, carrier, gain, boundary, slot):
        self.gain[carrier] = gain
        if boundary and not (self.follow[carrier] or self.hold[carrier] or self.enable[carrier]):
            self.hold[carrier] = True
        elif boundary or (self.hold[carrier] and slot == RELEASE_SLOT):
            self.bin[carrier] = self.setting_bin[carrier]
            self.follow[carrier] = not self.enable[carrier]
            self.hold[carrier] = False


def carrier_words(bins, num_ant, settings, events, num_frames):
    """Expected words of one segment in output order.

    bins: list per antenna of (re, im) arrays [frames, 64].
    settings: 35 (enable, bin) pairs in force at the segment start.
    events: dicts with frame, kind ('set', 'strobe', 'edge'), carrier and values; 'edge'
    events have delta 0 (applies to this frame) or 1 (from the next frame).
    """
    state = CarrierState(settings)
    words = []
    for m in range(num_frames):
        late = []
        # settings change at the frame's trigger, its strobes follow
        for ev in events:
            if ev["frame"] == m and ev["kind"] == "set":
                state.set(ev["carrier"], ev["enable"], ev["bin"])
        for ev in events:
            if ev["frame"] == m and ev["kind"] == "strobe":
                state.strobe(ev["carrier"], ev["gain"], ev["boundary"], ev["frame"] % 8)
        for ev in events:
            if ev["frame"] == m and ev["kind"] == "edge":
                if ev["delta"] == 0:
                    state.strobe(ev["carrier"], ev["gain"], ev["boundary"], ev["frame"] % 8)
                else:
                    late.append(ev)
        for c in range(NUM_CARRIERS):
            k = state.bin[c]
            sample = []
            clipped = False
            for ant in range(MAX_ANT):
                if ant < num_ant:
                    re, im = bins[ant]
                    i_out, i_clip = agc(re[m, k], state.gain[c])
                    q_out, q_clip = agc(im[m, k], state.gain[c])
                    clipped = clipped or i_clip or q_clip
                    sample += [i_out, q_out]
                else:
                    sample += [0, 0]
            words.append({"frame": m, "carrier": c, "clipped": int(clipped), "sample": sample,
                          "gain": state.gain[c], "bin": k})
        for ev in late:
            state.strobe(ev["carrier"], ev["gain"], ev["boundary"], ev["frame"] % 8)
    return words
