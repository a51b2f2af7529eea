"""Bit-accurate model of the sync and detection unit, written from its specification."""

import math

import numpy as np

# SIZES
REGION_LEN = 96  # samples read per antenna
NUM_LAGS = 46
LAG_NOMINAL = 18  # lag of a zero-delay path
REGION_LEAD = 18  # samples read before the nominal midamble position
REF_LEN = 26
NUM_TSC = 8
ADDR_MASK = 511
NOBURST_SHIFT = {1: 8, 4: 9}  # pre-screen: 2^shift * best excess window against ratio * region energy
FAR_LAGS = 14  # far excess starts 7 symbols from the peak
FAR_FLOOR_GAIN = 3  # far floor: noise floor + (3 E* (u(d)^2 + 128)) >> 13, E* the peak lag energy
FAR_FLOOR_BASE = 128
FAR_FLOOR_SHIFT = 13
AMBIGUITY_SHIFT = 9  # 2^9 A >= ratio * M*
FLOOR_SHIFT = 10
FLOOR_GAIN = {1: 69, 4: 35}  # noise floor per lag, E_R * gain / 2^10, by antenna count
ROT_STEP = (4, 3)  # per sample, in pi/16: GMSK pi/2 and 8PSK 3pi/8 per symbol
COEF_ONE = 1 << 14


def rotation_table():
    """cos and sin of p * pi/16, p = 0 .. 31, signed Q1.14."""
    cos = [int(math.floor(COEF_ONE * math.cos(p * math.pi / 16) + 0.5)) for p in range(32)]
    sin = [int(math.floor(COEF_ONE * math.sin(p * math.pi / 16) + 0.5)) for p in range(32)]
    return np.array(cos, dtype=np.int64), np.array(sin, dtype=np.int64)


COS_TABLE, SIN_TABLE = rotation_table()


def derotate(i, q, index, modulation):
    """Derotator: samples (int arrays) times exp(-j * index * step * pi/16), 3 fraction bits out."""
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    step = ROT_STEP[int(modulation)]
    phase = (-(np.asarray(index, dtype=np.int64) * step)) & 31
    c = COS_TABLE[phase]
    s = SIN_TABLE[phase]
    out_i = (i * c - q * s + 1024) >> 11
    out_q = (i * s + q * c + 1024) >> 11
    return out_i, out_q


def midamble_signs(word):
    """Reference signs of the correlator for one 26-bit midamble word."""
    bits = [(word >> j) & 1 for j in range(REF_LEN)]
    return np.array([1 - 2 * b for b in bits], dtype=np.int64)


# Decibel conversion of the common log unit: 64-entry table of 10*log10(1 + k/64) in 2^-16 dB,
# linear interpolation on the 16 bits after the index, result in 1/64 dB.
DB_TABLE = [round(65536 * 10 * math.log10(1 + k / 64)) for k in range(65)]
DB_PER_OCTAVE = round(65536 * 10 * math.log10(2))


def log_db(x):
    """10*log10(x) in 1/64 dB for x >= 1."""
    lead = x.bit_length() - 1
    below = x - (1 << lead)
    mant = (below << 22) >> lead if lead <= 22 else below >> (lead - 22)
    index, frac = mant >> 16, mant & 0xFFFF
    step = DB_TABLE[index + 1] - DB_TABLE[index]
    fine = lead * DB_PER_OCTAVE + DB_TABLE[index] + ((step * frac) >> 16) + (1 << 9)
    return fine >> 10


def sidelobe(word, shift):
    """Aperiodic autocorrelation of a 26-bit midamble word at a shift in symbols."""
    overlap = REF_LEN - shift
    if overlap <= 0:
        return 0
    differ = (word ^ (word >> shift)) & ((1 << overlap) - 1)
    return overlap - 2 * bin(differ).count("1")


def data_margin(distance):
    """Z(d) = round(sqrt(d / 2)) for a lag distance d of 14 to 45."""
    return 3 + int(distance >= 25) + int(distance >= 41)


def sidelobe_factor(word, distance):
    """u(d)^2 with u(d) = 2 max(|R(floor(d/2))|, |R(ceil(d/2))|) + Z(d)."""
    level = max(abs(sidelobe(word, distance // 2)), abs(sidelobe(word, (distance + 1) // 2)))
    u = 2 * level + data_margin(distance)
    return u * u


def noise_floor(region_energy, antennas):
    return (int(region_energy) * FLOOR_GAIN[antennas]) >> FLOOR_SHIFT


def window_len(num_taps):
    taps = int(num_taps) & 7
    return 2 * (7 if taps == 0 else taps)


class Job:
    """One job: its descriptor fields and the window buffer of every antenna."""

    def __init__(self, nominal, half_sample, table_bank, window_i, window_q):
        self.nominal = int(nominal)
        self.half_sample = int(half_sample)
        self.table_bank = int(table_bank)
        self.window_i = np.asarray(window_i, dtype=np.int64)  # antennas x 512
        self.window_q = np.asarray(window_q, dtype=np.int64)


class Tables:
    """Both table banks as the register block presents them."""

    def __init__(self, midambles, training_start, num_taps):
        self.midambles = midambles  # [bank][tsc] 26-bit words
        self.training_start = training_start  # [bank]
        self.num_taps = num_taps  # [bank]


def energies(job, tables):
    """Region energy and the single-lag energies E[rotation][tsc][lag]."""
    bank = job.table_bank
    start = (job.nominal + 2 * tables.training_start[bank] - REGION_LEAD) & ADDR_MASK
    addr = (start + np.arange(REGION_LEN)) & ADDR_MASK
    yi = job.window_i[:, addr]
    yq = job.window_q[:, addr]
    region_energy = int(np.sum(yi * yi + yq * yq))

    signs = np.stack([midamble_signs(w) for w in tables.midambles[bank]])  # tsc x 16
    pos = np.arange(NUM_LAGS)[:, None] + 2 * np.arange(REF_LEN)[None, :]  # lag x 16
    index = addr & 31  # phase reference is window sample 0
    lag_energy = np.zeros((2, NUM_TSC, NUM_LAGS), dtype=np.int64)
    for rot in range(2):
        di, dq = derotate(yi, yq, index[None, :], rot)
        xi = di >> 3
        xq = dq >> 3
        ci = np.einsum("alj,tj->atl", xi[:, pos], signs)
        cq = np.einsum("alj,tj->atl", xq[:, pos], signs)
        ci >>= 2
        cq >>= 2
        lag_energy[rot] = np.sum(ci * ci + cq * cq, axis=0)
    return region_energy, lag_energy


def decide(job, tables, noburst_ratio, ambiguity_ratio, antennas, lag_energy=None, region_energy=None):
    """Decisions and result fields of one job, as a dict."""
    if lag_energy is None:
        region_energy, lag_energy = energies(job, tables)
    bank = job.table_bank
    span = window_len(tables.num_taps[bank])

    # Excess over the noise floor: its window sums pick rotation and TSC, first best
    # in (rotation, tsc, start) order
    floor = noise_floor(region_energy, antennas)
    excess = np.maximum(lag_energy - floor, 0)
    starts = np.arange(NUM_LAGS - span + 1)

    def windows(values):
        csum = np.concatenate([np.zeros(values.shape[:-1] + (1,), dtype=np.int64), np.cumsum(values, axis=-1)], axis=-1)
        return csum[..., starts + span] - csum[..., starts]

    excess_win = windows(excess)
    pass_best = excess_win.max(axis=2)
    best = int(np.argmax(pass_best.reshape(-1)))  # argmax returns the first maximum
    rot, tsc = np.unravel_index(best, pass_best.shape)
    best_win = int(pass_best[rot, tsc])

    # Candidate LS window starts: every start whose window holds l*, the first largest lag.
    # The channel estimator chooses among them by its own residual.
    e = lag_energy[rot, tsc]
    peak_lag = int(np.argmax(e))
    peak = int(e[peak_lag])
    first = max(peak_lag - span + 1, 0)
    last = min(peak_lag, NUM_LAGS - span)

    # Gaussian fit: parabola through the log energies of the peak and its neighbours
    frac = 0
    if 0 < peak_lag < NUM_LAGS - 1:
        level = [log_db(max(int(e[peak_lag + k]), 1)) for k in (-1, 0, 1)]
        a = max(level[1] - level[0], 0)
        b = max(level[1] - level[2], 0)
        den = a + b
        if den != 0:
            num = abs(a - b)
            quot = (256 * num + den) // (2 * den)
            frac = quot if a >= b else -quot

    timing = (peak_lag - LAG_NOMINAL) * 256 + frac - 128 * job.half_sample
    timing = ((timing + (1 << 15)) & 0xFFFF) - (1 << 15)
    p0 = job.nominal + 2 * tables.training_start[bank]
    mid_start = (p0 + first - LAG_NOMINAL + span - 2) & ADDR_MASK

    no_burst = (best_win << NOBURST_SHIFT[antennas]) <= noburst_ratio * region_energy

    # Far excess over a floor that follows the chosen midamble's own sidelobe at each
    # distance from the peak, because a single path puts its sidelobes on every antenna alike
    word = tables.midambles[bank][tsc]
    far_floor = np.zeros(NUM_LAGS, dtype=np.int64)
    other = 0
    for lag in range(NUM_LAGS):
        distance = abs(lag - peak_lag)
        if distance < FAR_LAGS:
            continue
        factor = FAR_FLOOR_GAIN * (sidelobe_factor(word, distance) + FAR_FLOOR_BASE)
        far_floor[lag] = floor + ((peak * factor) >> FAR_FLOOR_SHIFT)
        other += max(int(e[lag]) - int(far_floor[lag]), 0)
    ambiguous = (not no_burst) and ((other << AMBIGUITY_SHIFT) >= ambiguity_ratio * best_win)

    return {
        "no_burst": int(no_burst),
        "ambiguous": int(ambiguous),
        "modulation": int(rot),
        "tsc": int(tsc),
        "mid_start": int(mid_start),
        "starts": last - first,
        "timing": int(timing),
        "peak_energy": best_win,
        "region_energy": int(region_energy),
        # search internals
        "first_start": first,
        "peak_lag": peak_lag,
        "peak_lag_energy": peak,
        "far_excess": other,
        "floor": floor,
        "far_floor": far_floor,
    }
