"""Per-carrier NCO and the second-order frequency loop."""

import math

import numpy as np

from . import params as P
from .timing import round_shift

MASK = (1 << P.NCO_BITS) - 1


def signed(word):
    word = int(word) & MASK
    return word - (1 << P.NCO_BITS) if word >> (P.NCO_BITS - 1) else word


class Nco:
    """32-bit phase accumulator; sample k is derotated by the phase before the k-th step."""

    def __init__(self, word=0, phase=0):
        self.word = int(word) & MASK
        self.phase = int(phase) & MASK

    def derotate(self, x):
        """x: bank samples (count x antennas); the same phase for every antenna."""
        count = x.shape[0]
        steps = (self.phase + np.arange(count, dtype=object) * self.word) % (1 << P.NCO_BITS)
        angle = np.array([float(s) for s in steps]) * (2.0 * math.pi / 2.0**P.NCO_BITS)
        self.phase = (self.phase + count * self.word) & MASK
        return x * np.exp(-1j * angle)[:, None]

    def derotate_integer(self, i, q):
        """12-bit words (count x antennas) through the unit's table and rounding."""
        count = i.shape[0]
        steps = (self.phase + np.arange(count, dtype=object) * self.word) % (1 << P.NCO_BITS)
        cos, sin = rotator(np.array([int(s) for s in steps], dtype=np.int64))
        self.phase = (self.phase + count * self.word) & MASK
        cos, sin = cos[:, None], sin[:, None]
        half = 1 << 14
        y_i = _sat12((i * cos + q * sin + half) >> 15)
        y_q = _sat12((q * cos - i * sin + half) >> 15)
        return y_i, y_q


# INTEGER DEROTATION
TABLE_BITS = 13
ROTATOR_ONE = 32767


def rotator(phase):
    """C and S of the carrier recovery table for 32-bit phases, at the centre of each step."""
    p = np.asarray(phase, dtype=np.int64) >> (P.NCO_BITS - TABLE_BITS)
    angle = (p + 0.5) * (2.0 * math.pi / (1 << TABLE_BITS))
    return np.floor(ROTATOR_ONE * np.cos(angle) + 0.5).astype(np.int64), \
        np.floor(ROTATOR_ONE * np.sin(angle) + 0.5).astype(np.int64)


def _sat12(v):
    top = (1 << (P.IQ_BITS - 1)) - 1
    return np.clip(v, -top - 1, top)


class FrequencyLoop:
    """Frequency and frequency rate, updated once per accepted burst estimate.

    rate += round(e / 2^ki) and offset += round(e / 2^kp) + rate in NCO word units,
    both 32-bit and wrapping, where a shift of 0 turns its term off. The NCO word in
    force is the carrier's ACT_NCO plus the offset.

    Gear shift: the first acq_count estimates after a restart use kp = acq_kp with the
    rate held, and later ones kp and ki. A boundary takes the committed settings, then a
    retune (bin or enable changed) clears offset, rate and count, and any other change of
    the base word or the gains clears the count. The estimate of the strobe comes after.
    """

    COUNT_MAX = (1 << 7) - 1

    def __init__(self, base_word, kp_shift, ki_shift, acq_kp_shift=0, acq_count=0, tuning=(0, 1)):
        self.base = signed(base_word)
        self.kp = kp_shift
        self.ki = ki_shift
        self.acq_kp = acq_kp_shift
        self.acq_count = acq_count
        self.tuning = tuning  # (bin, enable)
        self.count = 0
        self.offset = 0
        self.rate = 0

    def boundary(self, base_word, kp_shift, ki_shift, acq_kp_shift=0, acq_count=0, tuning=(0, 1)):
        """Settings of a committed set, taken at a boundary strobe before its estimate."""
        new = (signed(base_word), kp_shift, ki_shift, acq_kp_shift, acq_count, tuning)
        if tuning != self.tuning:
            self.offset = 0
            self.rate = 0
            self.count = 0
        elif new != (self.base, self.kp, self.ki, self.acq_kp, self.acq_count, self.tuning):
            self.count = 0
        self.base, self.kp, self.ki, self.acq_kp, self.acq_count, self.tuning = new

    @property
    def acquiring(self):
        return self.count < self.acq_count

    def update(self, error_word):
        e = int(error_word)
        kp, ki = (self.acq_kp, 0) if self.acquiring else (self.kp, self.ki)
        if ki:
            self.rate = signed(self.rate + round_shift(e, ki))
        self.offset = signed(self.offset + (round_shift(e, kp) if kp else 0) + self.rate)
        self.count = min(self.count + 1, self.COUNT_MAX)

    @property
    def word(self):
        return (self.base + self.offset) & MASK
