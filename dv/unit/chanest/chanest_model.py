"""Model of the channel estimator, written from its unit specification."""

import math

import numpy as np

# SIZES
MIDAMBLE_LEN = 26
MAX_TAPS = 7
MAX_STREAMS = 8
ADDR_MASK = 511
CH_MAX = (1 << 15) - 1
CH_MIN = -(1 << 15)
DB_MAX = (1 << 15) - 1
DB_FLOOR = -(1 << 15)
NOISE_MAX = (1 << 32) - 1
PINV_SHIFT = 15
RECIP_SHIFT = 19
COV_MANT_LEAD = 14  # the largest covariance part keeps its leading one at bit 14 or 15
FREQ_SHIFT = 3
CORDIC_W = 24
NORM_IN_W = 40
ANGLE_STEPS = 1 << 16
DB_STEPS = 64

# Frequency refinement: two steps, each derotating the samples by the estimate so far.
REFINEMENTS = 3
HALF_SYMBOL_GAIN = 48396  # round(2^16 * 48/65)
MASK32 = (1 << 32) - 1
ROT_ROUND = 32 - 13
TRIG_AMP = 32767


def _octant_entry(index):
    angle = (index + 0.5) * 2.0 * math.pi / 8192
    return (int(math.floor(TRIG_AMP * math.cos(angle) + 0.5)), int(math.floor(TRIG_AMP * math.sin(angle) + 0.5)))


OCTANT_TABLE = [_octant_entry(k) for k in range(1024)]


def rot_sincos(phase):
    """Cosine and sine of a 13-bit phase from the NCO's first-octant table."""
    octant = (phase >> 10) & 7
    index = (~phase & 1023) if octant & 1 else phase & 1023
    cos_mag, sin_mag = OCTANT_TABLE[index]
    swap = (octant ^ (octant >> 1)) & 1
    if swap:
        cos_mag, sin_mag = sin_mag, cos_mag
    cos_neg = ((octant >> 2) ^ (octant >> 1)) & 1
    sin_neg = (octant >> 2) & 1
    return (-cos_mag if cos_neg else cos_mag), (-sin_mag if sin_neg else sin_mag)


def derotate_samples(yi, yq, step_word, n_obs):
    """Turn sample n of phase p back by u times the step, u = 2n + p - (N - 1) half symbols."""
    step = ((step_word * HALF_SYMBOL_GAIN + (1 << 15)) >> 16) & MASK32
    base = ((n_obs - 1) * step) & MASK32
    out_i = yi.copy()
    out_q = yq.copy()
    for p in range(2):
        acc = (p * step - base) & MASK32
        for n in range(n_obs):
            c, sn = rot_sincos(((acc + (1 << (ROT_ROUND - 1))) & MASK32) >> ROT_ROUND)
            for s in range(p, yi.shape[0], 2):
                a_i, a_q = int(yi[s, n]), int(yq[s, n])
                out_i[s, n] = sat_ch((a_i * c + a_q * sn + (1 << 14)) >> 15)
                out_q[s, n] = sat_ch((a_q * c - a_i * sn + (1 << 14)) >> 15)
            acc = (acc + 2 * step) & MASK32
    return out_i, out_q


# Derotator (sync unit): exp(-j * index * step * pi/16), Q1.14 table, 3 fraction bits out.
ROT_STEP = (4, 3)  # GMSK pi/2 and 8PSK 3pi/8 per symbol, per sample in pi/16
ROT_ONE = 1 << 14
ROT_COS = [int(math.floor(ROT_ONE * math.cos(p * math.pi / 16) + 0.5)) for p in range(32)]
ROT_SIN = [int(math.floor(ROT_ONE * math.sin(p * math.pi / 16) + 0.5)) for p in range(32)]


def taps_used(num_taps):
    num_taps = int(num_taps) & 7
    return 7 if num_taps == 0 else num_taps


def sat(value, lo, hi):
    return min(max(int(value), lo), hi)


def sat_ch(value):
    return sat(value, CH_MIN, CH_MAX)


def recip_dof(taps):
    return int(math.floor((1 << RECIP_SHIFT) / (27 - 2 * taps) + 0.5))


def half_spacing(taps):
    n_obs = 27 - taps
    return n_obs - n_obs // 2


def freq_gain(taps):
    return int(math.floor((1 << 19) * 65 / (96 * half_spacing(taps)) + 0.5))


def cir_offset(num_ant):
    if num_ant == 1:
        return 0
    pairs = num_ant * (num_ant - 1)
    return int(math.floor(DB_STEPS * 10 * math.log10(pairs / (2 * num_ant)) + 0.5))


def pair_counted(num_ant, row, col):
    if num_ant == 1:
        return False
    return row < col and (row & 1) == (col & 1) and (row >> 1) != (col >> 1)


def cov_index(row, col):
    return row * MAX_STREAMS - row * (row - 1) // 2 + (col - row)


def round_shift(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def cov_block(sums):
    """Block exponent and mantissas of the covariance sums {(row, col): (re, im)}."""
    bits = 0
    for parts in sums.values():
        for x in parts:
            bits |= x if x >= 0 else ~x
    exponent = max(0, bits.bit_length() - 1 - COV_MANT_LEAD)
    mant = {key: (sat_ch(round_shift(re, exponent)), sat_ch(round_shift(im, exponent))) for key, (re, im) in sums.items()}
    return exponent, mant


def derotate(i, q, index, modulation):
    phase = (-(index * ROT_STEP[modulation])) & 31
    c, s = ROT_COS[phase], ROT_SIN[phase]
    return (i * c - q * s + 1024) >> 11, (i * s + q * c + 1024) >> 11


def norm_shift(x, y):
    """Smallest right shift that brings both parts into CORDIC_W signed bits."""
    lo, hi = -(1 << (CORDIC_W - 1)), (1 << (CORDIC_W - 1)) - 1
    for shift in range(NORM_IN_W - CORDIC_W + 1):
        if lo <= (x >> shift) <= hi and lo <= (y >> shift) <= hi:
            return shift
    raise ValueError("normalizer input out of range")


def db64(value):
    return DB_STEPS * 10.0 * math.log10(value)


def fit(yi, yq, taps, n_obs, streams, train, pinv):
    """LS taps, reconstruction, residual, tap energy and the two half correlations."""
    half = n_obs // 2
    # LS taps
    h_i = np.zeros((streams, MAX_TAPS), dtype=np.int64)
    h_q = np.zeros((streams, MAX_TAPS), dtype=np.int64)
    half_lsb = 1 << (PINV_SHIFT - 1)
    for s in range(streams):
        for k in range(taps):
            acc_i = sum(int(pinv(k, n)) * int(yi[s, n]) for n in range(n_obs))
            acc_q = sum(int(pinv(k, n)) * int(yq[s, n]) for n in range(n_obs))
            h_i[s, k] = sat_ch((acc_i + half_lsb) >> PINV_SHIFT)
            h_q[s, k] = sat_ch((acc_q + half_lsb) >> PINV_SHIFT)

    # Reconstruction and residual
    r_i = np.zeros((streams, n_obs), dtype=np.int64)
    r_q = np.zeros((streams, n_obs), dtype=np.int64)
    e_i = np.zeros((streams, n_obs), dtype=np.int64)
    e_q = np.zeros((streams, n_obs), dtype=np.int64)
    for s in range(streams):
        for n in range(n_obs):
            m = taps - 1 + n
            ri = sum(train[m - k] * int(h_i[s, k]) for k in range(taps))
            rq = sum(train[m - k] * int(h_q[s, k]) for k in range(taps))
            e_i[s, n] = sat_ch(int(yi[s, n]) - ri)
            e_q[s, n] = sat_ch(int(yq[s, n]) - rq)
            r_i[s, n] = sat_ch(ri)
            r_q[s, n] = sat_ch(rq)

    # Tap energy
    energy = int(sum(int(h_i[s, k]) ** 2 + int(h_q[s, k]) ** 2 for s in range(streams) for k in range(taps)))

    # Half correlations, y times conj(r)
    def corr(ns):
        re = sum(int(yi[s, n]) * int(r_i[s, n]) + int(yq[s, n]) * int(r_q[s, n]) for s in range(streams) for n in ns)
        im = sum(int(yq[s, n]) * int(r_i[s, n]) - int(yi[s, n]) * int(r_q[s, n]) for s in range(streams) for n in ns)
        return re, im

    x1 = corr(range(0, half))
    x2 = corr(range(n_obs - half, n_obs))

    return h_i, h_q, e_i, e_q, energy, x1, x2


def estimate(window_i, window_q, mid_start, modulation, num_taps, midamble, pinv, num_ant):
    """All outputs of one burst job.

    window_i, window_q: antennas x 512 integer window samples (12-bit).
    midamble: 26-bit word, bit k is training symbol k.
    pinv: function (tap, n) -> signed 16-bit entry of the job's bank and TSC.
    Returns a dict; values that pass through the CORDIC or the logarithm come with a bound.
    """
    taps = taps_used(num_taps)
    n_obs = 27 - taps
    streams = 2 * num_ant
    half = n_obs // 2

    # Samples y_s[n] at training symbol L - 1 + n, window sample mid_start + 2m + p
    yi = np.zeros((streams, n_obs), dtype=np.int64)
    yq = np.zeros((streams, n_obs), dtype=np.int64)
    for j in range(2 * n_obs):
        addr = (mid_start + 2 * (taps - 1) + j) & ADDR_MASK
        n, p = j >> 1, j & 1
        for a in range(num_ant):
            di, dq = derotate(int(window_i[a][addr]), int(window_q[a][addr]), addr, modulation)
            yi[2 * a + p, n] = di
            yq[2 * a + p, n] = dq

    train = [1 - 2 * ((midamble >> b) & 1) for b in range(MIDAMBLE_LEN)]
    h_i, h_q, e_i, e_q, energy, x1, x2 = fit(yi, yq, taps, n_obs, streams, train, pinv)

    # Covariance, e_i times conj(e_j), scaled by the reciprocal of N - L
    recip = recip_dof(taps)
    round_half = 1 << (RECIP_SHIFT - 1)
    noise = [0] * MAX_STREAMS
    cov = [(0, 0)] * (MAX_STREAMS * (MAX_STREAMS + 1) // 2)
    avg = {}
    sums = {}
    for row in range(streams):
        for col in range(row, streams):
            re = sum(int(e_i[row, n]) * int(e_i[col, n]) + int(e_q[row, n]) * int(e_q[col, n]) for n in range(n_obs))
            im = sum(int(e_q[row, n]) * int(e_i[col, n]) - int(e_i[row, n]) * int(e_q[col, n]) for n in range(n_obs))
            are = (re * recip + round_half) >> RECIP_SHIFT
            aim = (im * recip + round_half) >> RECIP_SHIFT
            avg[(row, col)] = (are, aim)
            sums[(row, col)] = (re, im)
            if row == col:
                noise[row] = sat(are, 0, NOISE_MAX)
    cov_exp, mant = cov_block(sums)
    for (row, col), parts in mant.items():
        cov[cov_index(row, col)] = parts
    noise_total = sum(noise)

    # Interference: magnitudes of the counted pairs, each through the normalizer
    interference = 0.0
    interference_tol = 0.0
    for (row, col), (are, aim) in avg.items():
        if pair_counted(num_ant, row, col):
            shift = norm_shift(are, aim)
            mag = math.hypot(are >> shift, aim >> shift)
            interference += mag * (1 << shift)
            # CORDIC magnitude bound of the common tests, plus the floor of the shift
            interference_tol += (1.0 + mag * 2.0**-18 + 1.5) * (1 << shift)

    # SNR and C/I, 1/64 dB. Each logarithm is within 0.57 steps, and the C/I offset is rounded.
    if energy == 0:
        snr, snr_tol = DB_FLOOR, 0.0
    elif noise_total == 0:
        snr, snr_tol = DB_MAX, 0.0
    else:
        snr = db64(energy) - db64(noise_total)
        snr_tol = 1.2
    if num_ant == 1:
        # One antenna reports C/(I+N), the same converter results as the SNR.
        cir, cir_tol = snr, snr_tol
    elif energy == 0:
        cir, cir_tol = DB_FLOOR, 0.0
    elif interference == 0.0:
        cir, cir_tol = DB_MAX, 0.0
    else:
        cir = db64(energy) - db64(interference) + cir_offset(num_ant)
        ratio = interference_tol / interference
        cir_tol = 1.2 + DB_STEPS * 10 * math.log10(1 + ratio) + 0.01
        if ratio > 0.5:
            cir_tol = float("inf")

    # Frequency: angles of the normalized half correlations, in 1/65536 turn
    def angle(x):
        shift = norm_shift(*x)
        xs, ys = x[0] >> shift, x[1] >> shift
        if xs == 0 and ys == 0:
            return 0.0, 0.0
        ang = math.atan2(ys, xs) / (2 * math.pi) * ANGLE_STEPS
        per_rad = ANGLE_STEPS / (2 * math.pi)
        tol = 1.0 + per_rad * math.sqrt(2) * 16 * 2.0**-6 / math.hypot(xs, ys)
        return ang, tol

    # Each pass gives a step from its phase step. The block derotates by the step from its own
    # CORDIC angles and the model by its rounded angles, so the angle doubt of a pass counts
    # again, plus half a step, through the derotation that the pass steers.
    gain = freq_gain(taps)
    freq = 0.0
    freq_tol = 1.0
    yi_pass, yq_pass = yi, yq
    for refinement in range(REFINEMENTS + 1):
        if refinement:
            _, _, _, _, _, x1, x2 = fit(yi_pass, yq_pass, taps, n_obs, streams, train, pinv)
        a1, t1 = angle(x1)
        a2, t2 = angle(x2)
        delta = (a2 - a1 + ANGLE_STEPS / 2) % ANGLE_STEPS - ANGLE_STEPS / 2
        freq += delta * gain / (1 << FREQ_SHIFT)
        steered = t1 + t2 + 0.5 if refinement < REFINEMENTS else 0.0
        freq_tol += (t1 + t2 + steered) * gain / (1 << FREQ_SHIFT)
        if refinement < REFINEMENTS:
            step = (int(round(delta)) * gain + (1 << (FREQ_SHIFT - 1))) >> FREQ_SHIFT
            yi_pass, yq_pass = derotate_samples(yi_pass, yq_pass, step, n_obs)

    return {
        "taps": taps,
        "h_i": h_i,
        "h_q": h_q,
        "noise": noise,
        "cov": cov,
        "cov_exp": cov_exp,
        "snr": snr,
        "snr_tol": snr_tol,
        "cir": cir,
        "cir_tol": cir_tol,
        "freq": freq,
        "freq_tol": freq_tol,
    }


# PRESENCE DECISION
# A job that sync passed holds a burst when its best excess window M* beats the region energy
# at a strict shift, or beats the residual noise of the fit by the build's gain. A job that
# sync flagged ambiguous gets the sync unit's former shift, since its second burst inflates
# both the region energy and the residual.
STRICT_SHIFT = {1: 5, 4: 7}
AMBIGUOUS_SHIFT = {1: 6, 4: 7}
PRESENCE_GAIN = {1: 48, 4: 64}


def strict_shift(num_ant, ambiguous):
    return AMBIGUOUS_SHIFT[num_ant] if ambiguous else STRICT_SHIFT[num_ant]


def present(peak_energy, region_energy, noise_total, ratio, num_ant, ambiguous=False):
    strict = (int(peak_energy) << strict_shift(num_ant, ambiguous)) > ratio * int(region_energy)
    fitted = int(peak_energy) * PRESENCE_GAIN[num_ant] > ratio * int(noise_total)
    return strict or fitted


def residual_noise(window_i, window_q, mid_start, modulation, num_taps, midamble, pinv_table, num_ant):
    """The sum of noise[s] over the streams, as estimate() forms it, in array arithmetic.

    pinv_table: taps x (27 - taps) array of the job's pseudo-inverse entries.
    """
    taps = taps_used(num_taps)
    n_obs = 27 - taps
    streams = 2 * num_ant
    j = np.arange(2 * n_obs)
    addr = (mid_start + 2 * (taps - 1) + j) & ADDR_MASK
    phase = (-(addr * ROT_STEP[modulation])) & 31
    c = np.array(ROT_COS, dtype=np.int64)[phase]
    sn = np.array(ROT_SIN, dtype=np.int64)[phase]
    yi = np.zeros((streams, n_obs), dtype=np.int64)
    yq = np.zeros((streams, n_obs), dtype=np.int64)
    for a in range(num_ant):
        wi = np.asarray(window_i[a], dtype=np.int64)[addr]
        wq = np.asarray(window_q[a], dtype=np.int64)[addr]
        yi[2 * a + (j & 1), j >> 1] = (wi * c - wq * sn + 1024) >> 11
        yq[2 * a + (j & 1), j >> 1] = (wi * sn + wq * c + 1024) >> 11
    pinv = np.asarray(pinv_table, dtype=np.int64)[:taps, :n_obs]
    half_lsb = 1 << (PINV_SHIFT - 1)
    h_i = np.clip((yi @ pinv.T + half_lsb) >> PINV_SHIFT, CH_MIN, CH_MAX)
    h_q = np.clip((yq @ pinv.T + half_lsb) >> PINV_SHIFT, CH_MIN, CH_MAX)
    train = np.array([1 - 2 * ((midamble >> b) & 1) for b in range(MIDAMBLE_LEN)], dtype=np.int64)
    basis = np.array([[train[taps - 1 + n - k] for k in range(taps)] for n in range(n_obs)], dtype=np.int64)
    e_i = np.clip(yi - h_i @ basis.T, CH_MIN, CH_MAX)
    e_q = np.clip(yq - h_q @ basis.T, CH_MIN, CH_MAX)
    recip = recip_dof(taps)
    total = 0
    for s in range(streams):
        re = int(np.dot(e_i[s], e_i[s]) + np.dot(e_q[s], e_q[s]))
        total += sat((re * recip + (1 << (RECIP_SHIFT - 1))) >> RECIP_SHIFT, 0, NOISE_MAX)
    return total


# PLACEMENT SEARCH
# Sync passes the first candidate start and the count starts = C - 1. Here mid_start is the
# job's own field, the window sample of training symbol L - 1 at the first candidate, which is
# 2 (L - 1) samples later than the mid_start argument of estimate().
def fetch_len(num_taps, starts):
    return 2 * (27 - taps_used(num_taps)) + 2 * ((int(starts) + 1) // 2)


def search_passes(starts):
    return 0 if int(starts) == 0 else (int(starts) + 1) // 2 + 1


def offset_residuals(window_i, window_q, mid_start, offsets, modulation, num_taps, midamble, pinv, num_ant):
    """rho[q][a], the exact residual energy of antenna a fitted at sample offset q."""
    taps = taps_used(num_taps)
    n_obs = 27 - taps
    table = np.array([[int(pinv(k, n)) for n in range(n_obs)] for k in range(taps)], dtype=np.int64)
    train = [1 - 2 * ((midamble >> b) & 1) for b in range(MIDAMBLE_LEN)]
    basis = np.array([[train[taps - 1 + n - k] for k in range(taps)] for n in range(n_obs)], dtype=np.int64)
    cos = np.array(ROT_COS, dtype=np.int64)
    sin = np.array(ROT_SIN, dtype=np.int64)
    half_lsb = 1 << (PINV_SHIFT - 1)
    rho = []
    for q in offsets:
        addr = (mid_start + q + 2 * np.arange(n_obs)) & ADDR_MASK
        phase = (-(addr * ROT_STEP[modulation])) & 31
        c, sn = cos[phase], sin[phase]
        row = []
        for a in range(num_ant):
            wi = np.asarray(window_i[a], dtype=np.int64)[addr]
            wq = np.asarray(window_q[a], dtype=np.int64)[addr]
            yi = (wi * c - wq * sn + 1024) >> 11
            yq = (wi * sn + wq * c + 1024) >> 11
            h_i = np.clip((table @ yi + half_lsb) >> PINV_SHIFT, CH_MIN, CH_MAX)
            h_q = np.clip((table @ yq + half_lsb) >> PINV_SHIFT, CH_MIN, CH_MAX)
            e_i = np.clip(yi - basis @ h_i, CH_MIN, CH_MAX)
            e_q = np.clip(yq - basis @ h_q, CH_MIN, CH_MAX)
            row.append(int(np.dot(e_i, e_i) + np.dot(e_q, e_q)))
        rho.append(row)
    return rho


def search(window_i, window_q, mid_start, starts, modulation, num_taps, midamble, pinv, num_ant):
    """First candidate of least R(c) = Q(c) + Q(c + 1) among c = 0 .. starts.

    Returns choice (c*), the chosen mid_start, R(c) per candidate, Q(q) per offset that the
    passes form (0 .. 2 floor(C/2) + 1), rho[q][a], the pass count and the fetch length.
    A job with starts = 0 has no search pass.
    """
    count = int(starts) + 1
    passes = search_passes(starts)
    offsets = range(2 * passes)
    rho = offset_residuals(window_i, window_q, mid_start, offsets, modulation, num_taps, midamble, pinv,
                           num_ant) if passes else []
    totals = [sum(row) for row in rho]
    residuals = [totals[c] + totals[c + 1] for c in range(count)] if passes else []
    choice = residuals.index(min(residuals)) if passes else 0
    return {
        "choice": choice,
        "mid_start": (mid_start + choice) & ADDR_MASK,
        "residuals": residuals,
        "offset_residuals": totals,
        "rho": rho,
        "passes": passes,
        "fetch": fetch_len(num_taps, starts),
    }


def estimate_placed(window_i, window_q, mid_start, starts, modulation, num_taps, midamble, pinv, num_ant):
    """search(), then estimate() at the chosen start. The dict holds both."""
    found = search(window_i, window_q, mid_start, starts, modulation, num_taps, midamble, pinv, num_ant)
    first_symbol = found["mid_start"] - 2 * (taps_used(num_taps) - 1)
    result = estimate(window_i, window_q, first_symbol & ADDR_MASK, modulation, num_taps, midamble, pinv, num_ant)
    result.update(found)
    return result


def placed_residual_noise(window_i, window_q, mid_start, starts, modulation, num_taps, midamble, pinv_table, num_ant):
    """residual_noise() at the start that search() chooses, mid_start and starts as sync gives them."""
    table = np.asarray(pinv_table, dtype=np.int64)
    found = search(window_i, window_q, mid_start, starts, modulation, num_taps, midamble, lambda k, n: table[k, n],
                   num_ant)
    first_symbol = (found["mid_start"] - 2 * (taps_used(num_taps) - 1)) & ADDR_MASK
    return residual_noise(window_i, window_q, first_symbol, modulation, num_taps, midamble, table, num_ant)


def no_burst_result():
    return {
        "taps": 0,
        "h_i": np.zeros((MAX_STREAMS, MAX_TAPS), dtype=np.int64),
        "h_q": np.zeros((MAX_STREAMS, MAX_TAPS), dtype=np.int64),
        "noise": [0] * MAX_STREAMS,
        "cov": [(0, 0)] * (MAX_STREAMS * (MAX_STREAMS + 1) // 2),
        "cov_exp": 0,
        "snr": DB_FLOOR,
        "snr_tol": 0.0,
        "cir": DB_FLOOR,
        "cir_tol": 0.0,
        "freq": 0.0,
        "freq_tol": 0.0,
    }
