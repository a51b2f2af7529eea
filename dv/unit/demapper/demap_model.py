"""Record model of the demapper, from doc/units/demapper.rst and the record format in doc/interface.rst."""

import math
import struct
from dataclasses import dataclass, field

METRIC_MAX = (1 << 20) - 1
MAX_DATA_SYMBOLS = 116
MIDAMBLE_LEN = 26
SOFT_LIMIT = 31
DB_FLOOR = -32768
DB_CEIL = 32767

# Reciprocal seed: the reciprocal at the middle of each of 64 intervals of [1, 2), Q0.16.
SEED = [round((1 << 23) / (129 + 2 * i)) for i in range(64)]

# Decibel conversion as the common blocks document it: 64-entry table of 10*log10(1 + k/64)
# in 2^-16 dB, linear interpolation on the 16 bits after the index, 10*log10(2) = 197283.
DB_TABLE = [round(65536 * 10 * math.log10(1 + k / 64)) for k in range(65)]
DB_PER_OCTAVE = round(65536 * 10 * math.log10(2))


def log2db(x, in_frac):
    """10*log10(x / 2^in_frac) in 1/64 dB, -32768 for 0."""
    if x == 0:
        return DB_FLOOR
    lead = x.bit_length() - 1
    below = x - (1 << lead)
    mant = (below << 22) >> lead if lead <= 22 else below >> (lead - 22)
    index, frac = mant >> 16, mant & 0xFFFF
    step = DB_TABLE[index + 1] - DB_TABLE[index]
    fine = (lead - in_frac) * DB_PER_OCTAVE + DB_TABLE[index] + ((step * frac) >> 16) + (1 << 9)
    return fine >> 10


def scale(sigma2, k):
    """Mantissa g and shift h with g / 2^h close to 64 K / sigma2."""
    s = max(sigma2, 1)
    p = s.bit_length() - 1
    u = (s << 15) >> p if p <= 15 else s >> (p - 15)
    r0 = SEED[(u >> 9) - 64]
    e = ((1 << 31) - u * r0) >> 9
    r1 = r0 + ((r0 * e + (1 << 21)) >> 22)
    g_full = k * r1
    q = max(15, g_full.bit_length() - 1)
    return g_full >> (q - 15), 25 + p - q


def soft_value(delta, g, h, bit):
    """Sign from the decided bit, magnitude from |delta|, never 0."""
    mag = max(1, min(SOFT_LIMIT, (abs(delta) * g + (1 << (h - 1))) >> h))
    return -mag if bit else mag


def decided_bit(job, tables, decision, lane):
    if job.gmsk:
        return decision & 1
    return (tables.labels[decision] >> (2 - lane)) & 1


@dataclass
class Tables:
    """One table bank: six layout fields, eight labels, eight midambles."""

    layout: list
    labels: list
    midambles: list


@dataclass
class Job:
    bank: int = 0
    gmsk: bool = True
    tsc: int = 0
    no_burst: bool = False
    ambiguous: bool = False
    low_quality: bool = False
    settings_changed: bool = False
    carrier: int = 0
    frame: int = 0
    slot: int = 0
    num_taps: int = 0
    ring: int = 0
    gain: int = 0
    clip_count: int = 0
    power: int = 0
    timestamp: int = 0
    nco_freq: int = 0
    freq_error: int = 0
    timing: int = 0
    snr: int = 0
    cir: int = 0
    noise: int = 0
    sigma2: int = 0
    soft_scale: int = 16
    symbols: list = field(default_factory=list)  # (index, decision, metrics[8], error)


def lane_masks(job, tables):
    """Per lane, the hypotheses with the bit at 1 and at 0."""
    if job.gmsk:
        return [([1], [0])]
    masks = []
    for lane in range(3):
        bit = 2 - lane
        ones = [x for x in range(8) if (tables.labels[x] >> bit) & 1]
        zeros = [x for x in range(8) if not (tables.labels[x] >> bit) & 1]
        masks.append((ones, zeros))
    return masks


def data_slot(index, layout):
    left_start, left_len, _, right_start, right_len, _ = layout
    if left_start <= index < left_start + left_len:
        slot = index - left_start
    elif right_start <= index < right_start + right_len:
        slot = left_len + index - right_start
    else:
        return None
    return slot if slot < MAX_DATA_SYMBOLS else None


def build_record(job, tables, sequence):
    """Record bytes of one job, given the job's table bank and the carrier's sequence number."""
    layout = tables.layout
    lanes = 1 if job.gmsk else 3
    slots = 0 if job.no_burst else min(layout[1] + layout[4], MAX_DATA_SYMBOLS)
    nbytes = lanes * slots
    soft = [0] * nbytes

    g, h = scale(job.sigma2, job.soft_scale)
    masks = lane_masks(job, tables)
    train_start = layout[2]
    training = tables.midambles[job.tsc]
    hyps = [0, 1] if job.gmsk else list(range(8))
    err_sum = data_count = train_sum = train_count = train_wrong = 0

    symbols = [] if job.no_burst else job.symbols
    for index, decision, metrics, error in symbols:
        slot = data_slot(index, layout)
        if slot is not None:
            for lane, (ones, zeros) in enumerate(masks):
                min_one = min((metrics[x] for x in ones), default=METRIC_MAX)
                min_zero = min((metrics[x] for x in zeros), default=METRIC_MAX)
                bit = decided_bit(job, tables, decision, lane)
                soft[lanes * slot + lane] = soft_value(min_one - min_zero, g, h, bit)
            err_sum += error
            data_count += 1
        if train_start <= index < train_start + MIDAMBLE_LEN:
            bit = (training >> (index - train_start)) & 1
            expected = bit if job.gmsk else 4 * bit
            train_wrong += int(decision != expected)
            train_sum += sum(metrics[x] for x in hyps)
            train_count += 1

    c = 4 if job.gmsk else 16
    a = err_sum * train_count * c
    b = train_sum * data_count
    if a == 0:
        evm = DB_FLOOR
    elif b == 0:
        evm = DB_CEIL
    else:
        evm = log2db(a, 0) - log2db(b, 0)
    power = DB_FLOOR if job.power == 0 else max(DB_FLOOR, log2db(job.power, 30) - 32 * job.gain)

    flags = (int(job.no_burst) | int(job.ambiguous) << 1 | int(job.clip_count != 0) << 2
             | int(job.settings_changed) << 3
             | int(not (job.no_burst or job.ambiguous or job.low_quality)) << 4
             | int(job.low_quality) << 5)
    body_words = (nbytes + 15) // 16
    tsc_mod = (job.tsc & 7) | (0 if job.gmsk else 0x10) | ((job.ring & 3) << 5)
    head = struct.pack(
        "<HBBIBBBBBBHIQIihhhhhhH",
        64 + 16 * body_words,
        1,
        job.carrier,
        job.frame,
        job.slot,
        job.num_taps,
        tsc_mod,
        flags,
        job.gain,
        train_wrong,
        job.clip_count,
        sequence & 0xFFFFFFFF,
        job.timestamp,
        job.nco_freq,
        job.freq_error,
        job.timing,
        job.snr,
        job.cir,
        evm,
        power,
        job.noise,
        nbytes,
    )
    head += bytes(64 - len(head))
    body = bytes(v & 0xFF for v in soft) + bytes(16 * body_words - nbytes)
    return head + body


def to_words(record):
    """128-bit words, byte 0 in the low bits."""
    return [int.from_bytes(record[i:i + 16], "little") for i in range(0, len(record), 16)]
