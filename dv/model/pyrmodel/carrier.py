"""Per-carrier NCO and the second-order frequency loop."""

import math

import numpy as np

from . import params as P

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


class FrequencyLoop:
    """Frequency and frequency rate, updated once per accepted burst estimate.

    rate += e >> ki and offset += (e >> kp) + rate, arithmetic shifts, in NCO word
    units. The NCO word in force is the carrier's ACT_NCO plus the offset.
    """

    def __init__(self, base_word, kp_shift, ki_shift):
        self.base = signed(base_word)
        self.kp = kp_shift
        self.ki = ki_shift
        self.offset = 0
        self.rate = 0

    def update(self, error_word):
        e = int(error_word)
        self.rate += e >> self.ki
        self.offset += (e >> self.kp) + self.rate

    @property
    def word(self):
        return (self.base + self.offset) & MASK
