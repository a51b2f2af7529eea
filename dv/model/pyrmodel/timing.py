"""Cubic Lagrange Farrow resampler (ratio 65/48) and the per-carrier timing loop."""

import numpy as np

from . import params as P

STEP = P.RESAMPLE_DOWN / P.RESAMPLE_UP  # input samples per output sample


def lagrange_weights(mu):
    """Weights of x[i-1], x[i], x[i+1], x[i+2] at fraction mu between x[i] and x[i+1]."""
    mu = np.asarray(mu, dtype=float)
    return np.stack(
        [
            -mu * (mu - 1.0) * (mu - 2.0) / 6.0,
            (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
            -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
            (mu + 1.0) * mu * (mu - 1.0) / 6.0,
        ],
        axis=-1,
    )


def _taps(x, base):
    """x[base - 1 .. base + 2] per output, zero before the first input."""
    idx = base[:, None] + np.arange(-1, 3)[None, :]
    taps = x[np.maximum(idx, 0)]
    taps[idx < 0] = 0
    return taps


def interpolate(x, positions):
    """x: input samples (count x antennas); positions in input samples. Inputs before
    sample 0 are zero, as in a carrier's history after a reset."""
    pos = np.asarray(positions, dtype=float)
    base = np.floor(pos).astype(int)
    w = lagrange_weights(pos - base)
    return np.einsum("nk,nka->na", w, _taps(x, base))


# INTEGER FARROW
# Positions in 1/1040 input sample, so one output step is 768 units and a timing
# unit (1/256 output sample) is 3.
UNITS = 1040
WEIGHT_ONE = 1 << 17
THIRD = 43691  # 2^17 / 3


def fraction_code(units):
    """m = round(65536 c / 65) + round(4096 f / 65) for position P = 16 c + f."""
    c, f = np.asarray(units) >> 4, np.asarray(units) & 15
    return (65536 * c * 2 + 65) // 130 + (4096 * f * 2 + 65) // 130


def integer_weights(m):
    """Q.17 weights of x[k-3] .. x[k] from the fraction code, arithmetic shifts."""
    m = np.asarray(m, dtype=np.int64)
    p = ((m * m + (1 << 15)) >> 16) - m
    g = (p * m + (1 << 15)) >> 16
    return np.stack([((2 * p - g) * THIRD + (1 << 16)) >> 17, g - p + WEIGHT_ONE - 2 * m, 2 * m - g,
                     ((g + p) * THIRD + (1 << 16)) >> 17], axis=-1)


def interpolate_integer(x, units):
    """x: 12-bit integer words (count x antennas, complex); units: positions in 1/1040
    input sample. Real and imaginary parts are filtered apart and saturated to 12 bits."""
    units = np.asarray(units, dtype=np.int64)
    base = units // UNITS
    w = integer_weights(fraction_code(units - base * UNITS))
    taps = _taps(x, base)
    top = (1 << (P.IQ_BITS - 1)) - 1
    out = []
    for part in (taps.real.astype(np.int64), taps.imag.astype(np.int64)):
        acc = np.einsum("nk,nka->na", w, part)
        out.append(np.clip((acc + (1 << 16)) >> 17, -top - 1, top))
    return out[0] + 1j * out[1]


def round_shift(value, shift):
    """round(value / 2^shift) as floor(value / 2^shift + 1/2), the value itself at shift 0."""
    value = int(value)
    if shift <= 0:
        return value
    return (value >> shift) + ((value >> (shift - 1)) & 1)


class TimingLoop:
    """Phase of the output grid, moved by a bounded ramp after each strobe.

    Every strobe sets the ramp: R = round(e / 2^shift) for an applied estimate e
    (1/256 sample, positive late), else 0, over n = floor((625 - guard) / 2) steps.
    Each step moves the grid by clamp(R, +-L) with L = min(ramp, 64), and what the
    window cannot reach is dropped.
    """

    RAMP_LIMIT = 64

    def __init__(self, shift, ramp, guard_point=616):
        self.shift = shift
        self.limit = min(int(ramp), self.RAMP_LIMIT)
        self.window = (625 - guard_point) // 2 if guard_point < 625 else 0
        self.remaining = 0  # ramp R, 1/256 sample
        self.steps = 0  # ramp steps left
        self.phase = 0  # 1/256 sample, accumulated correction

    def strobe(self, estimate_code=None):
        self.remaining = 0 if estimate_code is None else round_shift(estimate_code, self.shift)
        self.steps = self.window

    def reach(self, estimate_code):
        """Phase that one estimate moves the grid by over its window."""
        span = self.window * self.limit
        return max(-span, min(span, round_shift(estimate_code, self.shift)))

    def phase_after(self, count):
        """Grid phase after the next count outputs, without moving the loop."""
        phase, remaining, steps = self.phase, self.remaining, self.steps
        for _ in range(min(count, steps)):
            step = max(-self.limit, min(self.limit, remaining))
            phase += step
            remaining -= step
        return phase

    def advance(self, count):
        """Grid phase (1/256 sample) of each of the next count outputs, ramp applied."""
        out = np.empty(count, dtype=np.int64)
        for n in range(count):
            if self.steps > 0:
                step = max(-self.limit, min(self.limit, self.remaining))
                self.phase += step
                self.remaining -= step
                self.steps -= 1
            out[n] = self.phase
        return out
