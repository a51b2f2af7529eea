"""64-bin 2x-oversampled polyphase filter bank, bin selection and AGC."""

import math
from dataclasses import dataclass

import numpy as np

from . import params as P

BRANCH_TAPS = P.PROTO_TAPS // P.NUM_BINS  # 12
GROUP_DELAY = (P.PROTO_TAPS - 1) / 2.0  # input samples


# PROTOTYPE
PROTO_CUTOFF = 140e3
PROTO_BETA = 11.0
PROTO_SUM_BITS = 22  # coefficient codes sum to about 2^22 (DC gain 64 in Q1.16)


def design_prototype(taps=P.PROTO_TAPS, cutoff=PROTO_CUTOFF, beta=PROTO_BETA):
    """Kaiser-windowed sinc lowpass with unit DC gain."""
    fc = cutoff / float(P.INPUT_RATE)
    n = np.arange(taps) - GROUP_DELAY
    h = 2.0 * fc * np.sinc(2.0 * fc * n) * np.kaiser(taps, beta)
    return h / np.sum(h)


def prototype_codes(h, sum_bits=PROTO_SUM_BITS, bits=P.PROTO_BITS):
    """18-bit codes of a unit-gain prototype, scaled so that they sum to about 2^sum_bits."""
    top = (1 << (bits - 1)) - 1
    q = np.round(np.asarray(h) / np.sum(h) * 2.0**sum_bits)
    return np.clip(q, -top - 1, top).astype(np.int64)


def response(h, points=1 << 18):
    """Magnitude response in dB against frequency in Hz (0 .. fs/2)."""
    spec = np.fft.rfft(h, points)
    freq = np.arange(len(spec)) * P.INPUT_RATE / points
    mag = 20.0 * np.log10(np.maximum(np.abs(spec) / abs(np.sum(h)), 1e-15))
    return freq, mag


@dataclass
class PrototypeReport:
    passband_ripple_db: float  # peak to peak over |f| <= passband
    image_rejection_db: float  # least attenuation from the adjacent bin centre up to the alias band
    alias_rejection_db: float  # least attenuation of what folds onto the band at 400 kS/s
    attenuation_200k_db: float

    def lines(self):
        return [
            f"passband ripple      {self.passband_ripple_db:7.3f} dB (0 to 90 kHz)",
            f"image rejection      {self.image_rejection_db:7.2f} dB (200 to 300 kHz, adjacent bin)",
            f"alias rejection      {self.alias_rejection_db:7.2f} dB (300 kHz to 6.4 MHz, folds onto the band)",
            f"attenuation 200 kHz  {self.attenuation_200k_db:7.2f} dB",
        ]


def prototype_report(h, passband=90e3, stopband=200e3):
    """Ripple to 90 kHz, image rejection 200 to 300 kHz, alias rejection from 300 kHz."""
    freq, mag = response(h)
    alias_edge = P.BANK_RATE - 100e3
    pb = mag[freq <= passband]
    image = mag[(freq >= stopband) & (freq < alias_edge)]
    alias = mag[freq >= alias_edge]
    at200 = float(np.interp(200e3, freq, mag))
    return PrototypeReport(
        passband_ripple_db=float(np.max(pb) - np.min(pb)),
        image_rejection_db=float(-np.max(image)),
        alias_rejection_db=float(-np.max(alias)),
        attenuation_200k_db=-at200,
    )


# FILTER BANK
class FilterBank:
    """Streaming analysis bank for several antennas.

    Frame m is complete when input samples 32m .. 32m+31 have arrived. Its bin b is
    sum_p exp(j 2 pi b p / 64) u_p with u_p = sum_r h[p + 64 r] x[32m + 31 - p - 64 r],
    circularly shifted by 32 on odd frames, so bin b is the input shifted down by
    b * 200 kHz, filtered and sampled at 400 kS/s.
    """

    def __init__(self, h, antennas):
        self.h = np.asarray(h, dtype=float)
        self.antennas = antennas
        self.history = np.zeros((antennas, P.PROTO_TAPS), dtype=complex)
        self.frame = 0
        self.pending = np.zeros((antennas, 0), dtype=complex)
        # Branch p, tap r reads history position p + 64 r (newest first).
        self.taps = self.h.reshape(BRANCH_TAPS, P.NUM_BINS)

    def push(self, x):
        """Feed samples (antennas x N); returns frames x antennas x 64."""
        x = np.concatenate([self.pending, np.asarray(x, dtype=complex)], axis=1)
        count = x.shape[1] // P.FRAME_ADVANCE
        self.pending = x[:, count * P.FRAME_ADVANCE :]
        out = np.zeros((count, self.antennas, P.NUM_BINS), dtype=complex)
        b = np.arange(P.NUM_BINS)
        for i in range(count):
            block = x[:, i * P.FRAME_ADVANCE : (i + 1) * P.FRAME_ADVANCE]
            # Newest sample first.
            self.history = np.concatenate([block[:, ::-1], self.history[:, : -P.FRAME_ADVANCE]], axis=1)
            hist = self.history.reshape(self.antennas, BRANCH_TAPS, P.NUM_BINS)
            u = np.einsum("arp,rp->ap", hist, self.taps)
            if self.frame % 2:
                u = np.roll(u, -P.NUM_BINS // 2, axis=1)
            out[i] = np.fft.ifft(u, axis=1) * P.NUM_BINS
            self.frame += 1
        return out

    def run(self, x):
        """Whole record at once (vectorized); same result as push."""
        x = np.asarray(x, dtype=complex)
        count = x.shape[1] // P.FRAME_ADVANCE
        pad = np.concatenate([np.zeros((self.antennas, P.PROTO_TAPS), dtype=complex), x], axis=1)
        out = np.zeros((count, self.antennas, P.NUM_BINS), dtype=complex)
        for m in range(count):
            newest = P.PROTO_TAPS + P.FRAME_ADVANCE * m + P.FRAME_ADVANCE - 1
            seg = pad[:, newest - P.PROTO_TAPS + 1 : newest + 1][:, ::-1]
            u = np.einsum("arp,rp->ap", seg.reshape(self.antennas, BRANCH_TAPS, P.NUM_BINS), self.taps)
            if m % 2:
                u = np.roll(u, -P.NUM_BINS // 2, axis=1)
            out[m] = np.fft.ifft(u, axis=1) * P.NUM_BINS
        self.frame = count
        return out


# INTEGER BANK
BRANCH_SHIFT = 15
BRANCH_BITS = 18
TWIDDLE_FRAC = 14
AGC_MANTISSA = [int(round(2.0**15 * 2.0 ** (r / 12.0))) for r in range(12)]


def _sat(v, bits):
    top = (1 << (bits - 1)) - 1
    return np.clip(v, -top - 1, top)


def _round_shift(v, shift):
    return (v + (1 << (shift - 1))) >> shift


def twiddle_table():
    e = np.arange(46)
    c = np.round(2.0**TWIDDLE_FRAC * np.cos(2 * np.pi * e / 64)).astype(np.int64)
    s = np.round(-(2.0**TWIDDLE_FRAC) * np.sin(2 * np.pi * e / 64)).astype(np.int64)
    return c, s


_TW_COS, _TW_SIN = twiddle_table()


def _sdf_level(re, im, n_points, width):
    """One radix-2^2 level on blocks of n_points along the last axis (stream order)."""
    half = n_points // 2
    quarter = n_points // 4
    a_re, a_im = re[..., :half] + re[..., half:], im[..., :half] + im[..., half:]
    b_re, b_im = re[..., :half] - re[..., half:], im[..., :half] - im[..., half:]
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    for k1, (h_re, h_im) in enumerate(((a_re, a_im), (b_re, b_im))):
        y_re, y_im = h_re[..., quarter:], h_im[..., quarter:]
        if k1:
            y_re, y_im = y_im, -y_re  # times -j
        base = k1 * half
        out_re[..., base : base + quarter] = h_re[..., :quarter] + y_re
        out_im[..., base : base + quarter] = h_im[..., :quarter] + y_im
        out_re[..., base + quarter : base + half] = h_re[..., :quarter] - y_re
        out_im[..., base + quarter : base + half] = h_im[..., :quarter] - y_im
    if n_points in (64, 16):
        step = 64 // n_points
        n = np.arange(quarter)
        for k1 in range(2):
            for k2 in range(2):
                e = step * n * (k1 + 2 * k2)
                pos = k1 * half + k2 * quarter + n
                c, s = _TW_COS[e], _TW_SIN[e]
                x_re, x_im = out_re[..., pos], out_im[..., pos]
                out_re[..., pos] = _sat(_round_shift(x_re * c - x_im * s, TWIDDLE_FRAC), width)
                out_im[..., pos] = _sat(_round_shift(x_re * s + x_im * c, TWIDDLE_FRAC), width)
    if n_points > 4:
        for q in range(4):
            sl = slice(q * quarter, (q + 1) * quarter)
            out_re[..., sl], out_im[..., sl] = _sdf_level(out_re[..., sl], out_im[..., sl], quarter, width + 2)
    return out_re, out_im


BITREV6 = np.array([int(f"{s:06b}"[::-1], 2) for s in range(64)])


def integer_fft(re, im):
    """Radix-2^2 SDF arithmetic of the bank: natural-order input, bins in bin order."""
    o_re, o_im = _sdf_level(re.astype(np.int64), im.astype(np.int64), 64, 20)
    bins_re = np.empty_like(o_re)
    bins_im = np.empty_like(o_im)
    bins_re[..., BITREV6] = o_re
    bins_im[..., BITREV6] = o_im
    return bins_re, bins_im


def integer_bank(x_re, x_im, codes):
    """Bins of every frame (frames x antennas x 64) from 16-bit integer inputs.

    x_re, x_im: antennas x N integers. Branch sums are exact, rounded by 15 bits
    and saturated to 18 bits; FFT input j of frame m is branch (32 (m mod 2) - j) mod 64.
    """
    codes = np.asarray(codes, dtype=np.int64).reshape(BRANCH_TAPS, P.NUM_BINS)
    ants, n = x_re.shape
    frames = n // P.FRAME_ADVANCE
    pad_re = np.concatenate([np.zeros((ants, P.PROTO_TAPS), np.int64), np.asarray(x_re, np.int64)], axis=1)
    pad_im = np.concatenate([np.zeros((ants, P.PROTO_TAPS), np.int64), np.asarray(x_im, np.int64)], axis=1)
    m = np.arange(frames)[:, None, None]
    q = np.arange(BRANCH_TAPS)[None, :, None]
    p = np.arange(P.NUM_BINS)[None, None, :]
    idx = P.FRAME_ADVANCE * m + P.FRAME_ADVANCE - 1 - p - P.NUM_BINS * q + P.PROTO_TAPS  # frames x 12 x 64
    out_re = np.zeros((frames, ants, P.NUM_BINS), np.int64)
    out_im = np.zeros((frames, ants, P.NUM_BINS), np.int64)
    j = np.arange(P.NUM_BINS)
    for a in range(ants):
        acc_re = np.sum(pad_re[a][idx] * codes[None], axis=1)
        acc_im = np.sum(pad_im[a][idx] * codes[None], axis=1)
        v_re = _sat(_round_shift(acc_re, BRANCH_SHIFT), BRANCH_BITS)
        v_im = _sat(_round_shift(acc_im, BRANCH_SHIFT), BRANCH_BITS)
        order = (32 * (np.arange(frames)[:, None] % 2) - j[None, :]) % P.NUM_BINS
        d_re = np.take_along_axis(v_re, order, axis=1)
        d_im = np.take_along_axis(v_im, order, axis=1)
        out_re[:, a], out_im[:, a] = integer_fft(d_re, d_im)
    return out_re, out_im


def integer_agc(x_re, x_im, code):
    """Gain code on 24-bit bins: shift by code div 12, mantissa 2^(r/12), 12-bit output."""
    e, r = divmod(int(code), 12)
    y_re = (x_re * (1 << e) + (1 << 6)) >> 7
    y_im = (x_im * (1 << e) + (1 << 6)) >> 7
    clip = (y_re != _sat(y_re, 16)) | (y_im != _sat(y_im, 16))
    y_re, y_im = _sat(y_re, 16), _sat(y_im, 16)
    o_re = (y_re * AGC_MANTISSA[r] + (1 << 18)) >> 19
    o_im = (y_im * AGC_MANTISSA[r] + (1 << 18)) >> 19
    clip |= (o_re != _sat(o_re, P.IQ_BITS)) | (o_im != _sat(o_im, P.IQ_BITS))
    return _sat(o_re, P.IQ_BITS), _sat(o_im, P.IQ_BITS), clip


# AGC IN DOUBLE PRECISION
GAIN_REF = 2.0 ** (P.IQ_BITS - P.IN_IQ_BITS)  # gain code 0 maps 16-bit full scale to 12-bit


def gain_linear(code):
    """Each code is 2^(1/12), nominally 0.5 dB."""
    return GAIN_REF * 2.0 ** (code / 12.0)


def apply_gain(y, code):
    """Scale and round to 12-bit I/Q; returns (samples, clipped flags per word)."""
    v = np.asarray(y) * gain_linear(code)
    top = (1 << (P.IQ_BITS - 1)) - 1
    re = np.floor(np.real(v) + 0.5)
    im = np.floor(np.imag(v) + 0.5)
    clip = (re > top) | (re < -top - 1) | (im > top) | (im < -top - 1)
    re = np.clip(re, -top - 1, top)
    im = np.clip(im, -top - 1, top)
    return re + 1j * im, clip


def power_dbfs(samples):
    """Mean |x|^2 of 12-bit samples in dB relative to full scale (2048^2)."""
    p = float(np.mean(np.abs(samples) ** 2)) if np.size(samples) else 0.0
    return 10.0 * math.log10(max(p, 1e-12) / float(1 << (2 * (P.IQ_BITS - 1))))


def next_gain(code, power_db, clip_count, glob):
    """Gain for the same slot in the next frame, within the programmable step."""
    if not glob.agc_enable:
        return glob.agc_fixed_gain
    target = -glob.agc_target_code * P.GAIN_STEP_DB
    if clip_count > 0:
        change = -glob.agc_step
    else:
        change = int(np.clip(np.round((target - power_db) / P.GAIN_STEP_DB), -glob.agc_step, glob.agc_step))
    return int(np.clip(code + change, 0, P.GAIN_MAX_CODE))
