"""Soft bits, training-symbol errors, EVM and the record."""

import struct
from dataclasses import dataclass, field

import numpy as np

from . import params as P
from .equalizer import alphabet
from .stimulus import GMSK, POINTS

# Soft value = metric difference * K / sigma'^2 / SOFT_NORM, so K = 16 gives LLR units.
SOFT_NORM = 16.0
SOFT_MAX = (1 << (P.SOFT_BITS - 1)) - 1


def point_bits(point, tables, modulation):
    if modulation == GMSK:
        return [1 if point == 4 else 0]
    return tables.symbol_to_bits(int(point))


def soft_values(metrics, tables, modulation, sigma2, soft_scale, decided):
    """Max-log soft values per bit, positive for 0, as float and as 6-bit codes.

    A code takes its sign from the bit of the decided point and has magnitude 1 to 31, so a
    difference that rounds to 0 still carries the decision.
    """
    pts = alphabet(modulation)
    nbits = 1 if modulation == GMSK else 3
    labels = np.array([point_bits(p, tables, modulation) for p in pts])  # states x bits
    raw = np.zeros((metrics.shape[0], nbits))
    for b in range(nbits):
        one = labels[:, b] == 1
        raw[:, b] = np.min(metrics[:, one], axis=1) - np.min(metrics[:, ~one], axis=1)
    scaled = raw * soft_scale / max(sigma2, 1e-30) / SOFT_NORM
    bits = np.array([point_bits(p, tables, modulation) for p in decided]).reshape(raw.shape)
    # Half away from zero, as the demapper rounds its magnitudes
    magnitude = np.clip(np.floor(np.abs(scaled) + 0.5), 1, SOFT_MAX).astype(int)
    codes = np.where(bits == 1, -magnitude, magnitude)
    return raw.reshape(-1), scaled.reshape(-1), codes.reshape(-1)


def training_slices(y_mid, b_left, b_right, tables, tsc, modulation):
    """Slice each training symbol with its known neighbours fed back.

    y_mid holds the prefiltered midamble in the burst buffer's arrangement:
    symbols before the midamble centre (k < 13) come from the left prefilter and
    use b_left with symbols k+1 .. k+L-1 behind them, the rest from the right
    prefilter with b_right and symbols k-1 .. k-L+1. Every neighbour fed back is
    a training symbol. The decision is the lowest hypothesis of least metric.
    Returns the count of wrong slices and the sum over the slices of their
    hypothesis metrics (branch metrics less their minimum).
    """
    train = np.where(tables.midambles[tsc] > 0, 0, 4)
    pts = alphabet(modulation)
    half = P.MIDAMBLE_LEN // 2
    errors = 0
    metric_sum = 0.0
    for k in range(P.MIDAMBLE_LEN):
        if k < half:
            b, older = b_left, [k + j for j in range(1, len(b_left))]
        else:
            b, older = b_right, [k - j for j in range(1, len(b_right))]
        fb = sum(b[j] * POINTS[train[m]] for j, m in enumerate(older, start=1))
        z = y_mid[k] - fb
        metric = np.abs(z - b[0] * POINTS[pts]) ** 2
        errors += int(pts[int(np.argmin(metric))] != train[k])
        metric_sum += float(np.sum(metric - metric.min()))
    return errors, metric_sum


def training_errors(y_mid, b_left, b_right, tables, tsc, modulation):
    return training_slices(y_mid, b_left, b_right, tables, tsc, modulation)[0]


# Sum of |P_x - P_t|^2 over the hypotheses x for a right training slice P_t
HYPOTHESIS_SPREAD = {GMSK: 4.0, "8psk": 16.0}
NO_VALUE = -(1 << 15)
FULL_VALUE = (1 << 15) - 1


def evm_code(data_errors, slice_sum, slices, modulation):
    """EVM in 1/64 dB: the mean decided-branch error of the data symbols against the
    symbol power that the training slices give, S / (M C)."""
    if len(data_errors) == 0:
        return NO_VALUE
    error = float(np.mean(data_errors))
    power = slice_sum / (slices * HYPOTHESIS_SPREAD[modulation])
    if error <= 0.0:
        return NO_VALUE
    if power <= 0.0:
        return FULL_VALUE
    return int(np.clip(np.round(10.0 * np.log10(error / power) * P.DB_FRAC), NO_VALUE, FULL_VALUE))


# RECORD
@dataclass
class Record:
    carrier: int = 0
    frame: int = 0
    slot: int = 0
    num_taps: int = 0
    tsc: int = 0
    modulation: str = GMSK
    ring: int = 0
    no_burst: bool = False
    ambiguous: bool = False
    clipped: bool = False
    settings_changed: bool = False
    loops_updated: bool = False
    low_quality: bool = False
    stall: bool = False  # the window spans an input stall
    gain: int = 0
    training_errors: int = 0
    clip_count: int = 0
    sequence: int = 0
    timestamp: int = 0
    nco_freq: int = 0
    freq_error: int = 0
    timing: int = 0
    snr: int = 0
    cir: int = 0
    evm: int = 0
    power: int = 0
    noise: int = 0
    soft: np.ndarray = field(default_factory=lambda: np.zeros(0, dtype=int))
    # Float values the tests compare with tolerances; not part of the bytes.
    hard_bits: np.ndarray = field(default_factory=lambda: np.zeros(0, dtype=int))
    soft_float: np.ndarray = field(default_factory=lambda: np.zeros(0))
    detail: dict = field(default_factory=dict)

    @property
    def flags(self):
        bits = [self.no_burst, self.ambiguous, self.clipped, self.settings_changed, self.loops_updated, self.low_quality, self.stall]
        return sum(int(v) << i for i, v in enumerate(bits))

    @property
    def length(self):
        body = len(self.soft)
        return 64 + ((body + 15) // 16) * 16

    def header_bytes(self):
        tscmod = (self.tsc & 7) | ((1 if self.modulation != GMSK else 0) << 4) | ((self.ring & 3) << 5)
        head = struct.pack(
            "<HBBIBBBBBBHIQIihhhhhhH",
            self.length,
            1,
            self.carrier,
            self.frame & ((1 << 22) - 1),
            self.slot,
            self.num_taps,
            tscmod,
            self.flags,
            self.gain & 0xFF,
            min(self.training_errors, 255),
            self.clip_count & 0xFFFF,
            self.sequence & 0xFFFFFFFF,
            self.timestamp & ((1 << 64) - 1),
            self.nco_freq & 0xFFFFFFFF,
            _s32(self.freq_error),
            self.timing,
            self.snr,
            self.cir,
            self.evm,
            self.power,
            self.noise,
            len(self.soft),
        )
        return head + bytes(64 - len(head))

    def to_bytes(self):
        body = bytes(int(v) & 0xFF for v in self.soft)
        pad = bytes((-len(body)) % 16)
        return self.header_bytes() + body + pad

    @classmethod
    def from_bytes(cls, data):
        f = struct.unpack("<HBBIBBBBBBHIQIihhhhhhH", data[:50])
        rec = cls()
        (length, _version, rec.carrier, rec.frame, rec.slot, rec.num_taps, tscmod, flags, rec.gain,
         rec.training_errors, rec.clip_count, rec.sequence, rec.timestamp, rec.nco_freq, rec.freq_error,
         rec.timing, rec.snr, rec.cir, rec.evm, rec.power, rec.noise, count) = f
        rec.tsc = tscmod & 7
        rec.modulation = "8psk" if tscmod & 0x10 else GMSK
        rec.ring = (tscmod >> 5) & 3
        names = ["no_burst", "ambiguous", "clipped", "settings_changed", "loops_updated", "low_quality", "stall"]
        for i, n in enumerate(names):
            setattr(rec, n, bool(flags >> i & 1))
        soft = np.frombuffer(data[64 : 64 + count], dtype=np.int8).astype(int)
        rec.soft = soft
        assert length == rec.length
        return rec


def _s32(v):
    v = int(v)
    return max(min(v, (1 << 31) - 1), -(1 << 31))
