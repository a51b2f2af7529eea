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


def interpolate(x, positions):
    """x: input samples (count x antennas); positions in input samples, at least 1."""
    pos = np.asarray(positions, dtype=float)
    base = np.floor(pos).astype(int)
    mu = pos - base
    w = lagrange_weights(mu)
    idx = base[:, None] + np.arange(-1, 3)[None, :]
    return np.einsum("nk,nka->na", w, x[idx])


class TimingLoop:
    """Phase of the output grid in output samples, moved by a bounded ramp.

    An accepted estimate e (1/256 sample, positive late) asks for a correction of
    e >> shift. From the resampler's strobe on, every output sample moves the grid
    by at most ramp/256 sample until the correction is used up.
    """

    def __init__(self, shift, ramp):
        self.shift = shift
        self.ramp = ramp
        self.remaining = 0  # 1/256 sample
        self.phase = 0  # 1/256 sample, accumulated correction

    def start(self, estimate_code):
        self.remaining += int(estimate_code) >> self.shift

    def advance(self, count):
        """Grid phase (1/256 sample) of each of the next count outputs, ramp applied."""
        out = np.empty(count, dtype=np.int64)
        for n in range(count):
            if self.remaining:
                step = max(-self.ramp, min(self.ramp, self.remaining))
                self.phase += step
                self.remaining -= step
            out[n] = self.phase
        return out
