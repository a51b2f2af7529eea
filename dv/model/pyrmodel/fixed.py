"""Sync and channel estimator in the units' integer arithmetic."""

import importlib.util
import math
import os

import numpy as np

from . import params as P
from .chanest import ChanResult
from .sync import MODULATIONS, SyncResult

# The unit testbenches' bit-exact models are the reference for both units, so we
# load them from their folders instead of keeping a second copy here.
UNIT_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir, os.pardir, "unit")


def _load(name, *path):
    spec = importlib.util.spec_from_file_location(name, os.path.join(UNIT_DIR, *path))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


sync_unit = _load("pyr_sync_unit_model", "sync", "sync_model.py")
chanest_unit = _load("pyr_chanest_unit_model", "chanest", "chanest_model.py")

BUFFER = sync_unit.ADDR_MASK + 1
CH_FRAC = 8.0  # ch_iq_t has 3 fraction bits on the 12-bit scale
NOISE_FRAC = CH_FRAC * CH_FRAC
DB_MIN = -(1 << 15)
DB_MAX = (1 << 15) - 1
NOISE_FULL_SCALE = 5394  # 10 log10((2048 * 8)^2) in 1/64 dB
NOISE_ZERO = -8192
GAIN_DB = 32  # 1/64 dB per AGC gain code
ANGLE_STEPS = 1 << 16
CORDIC_B = 3687  # angle bound term of the common CORDIC at its defaults


def log_db(value):
    """pyr_log2db with no fraction bits, 1/64 dB, for value >= 1."""
    return sync_unit.log_db(int(value))


def sat16(value):
    return max(DB_MIN, min(DB_MAX, int(value)))


def buffers(samples):
    """Window samples as the burst memory holds them, sample k at address k."""
    count = min(samples.shape[-1], BUFFER)
    wi = np.zeros((samples.shape[0], BUFFER), dtype=np.int64)
    wq = np.zeros((samples.shape[0], BUFFER), dtype=np.int64)
    wi[:, :count] = np.real(samples[:, :count]).astype(np.int64)
    wq[:, :count] = np.imag(samples[:, :count]).astype(np.int64)
    return wi, wq


def unit_tables(tables):
    return sync_unit.Tables([tables.midamble_words()], [tables.training_start], [tables.num_taps])


# SYNC
def fit_timing(energy, peak, half_sample):
    """The sync unit's parabola on the log energies around a peak lag, 1/256 sample."""
    frac = 0
    if 0 < peak < len(energy) - 1:
        level = [log_db(max(int(energy[peak + k]), 1)) for k in (-1, 0, 1)]
        a = max(level[1] - level[0], 0)
        b = max(level[1] - level[2], 0)
        if a + b:
            quot = (256 * abs(a - b) + a + b) // (2 * (a + b))
            frac = quot if a >= b else -quot
    code = (peak - sync_unit.LAG_NOMINAL) * 256 + frac - 128 * int(half_sample)
    code = ((code + (1 << 15)) & 0xFFFF) - (1 << 15)
    return code / float(P.TIME_FRAC), code


def synchronize(window, tables, cfg):
    """Sync result of one window, bit for bit as the sync unit gives it."""
    antennas = window.samples.shape[0]
    wi, wq = buffers(window.samples)
    job = sync_unit.Job(window.nominal, window.half_sample, 0, wi, wq)
    unit = unit_tables(tables)
    region, energy = sync_unit.energies(job, unit)
    out = sync_unit.decide(job, unit, cfg.glob.noburst_ratio, cfg.glob.ambiguity_ratio, antennas,
                           lag_energy=energy, region_energy=region)

    span = sync_unit.window_len(tables.num_taps)
    starts = sync_unit.NUM_LAGS - span + 1

    def windows(values):
        csum = np.concatenate([np.zeros(values.shape[:-1] + (1,), dtype=np.int64), np.cumsum(values, axis=-1)],
                              axis=-1)
        return csum[..., span : span + starts] - csum[..., :starts]

    excess = np.maximum(energy - out["floor"], 0)
    return SyncResult(
        no_burst=bool(out["no_burst"]),
        ambiguous=bool(out["ambiguous"]),
        modulation=MODULATIONS[out["modulation"]],
        tsc=out["tsc"],
        start=out["first_start"],
        peak_lag=out["peak_lag"],
        timing=out["timing"] / float(P.TIME_FRAC),
        timing_code=out["timing"],
        mid_start=out["mid_start"],
        peak_energy=float(out["peak_energy"]),
        region_energy=float(region),
        far_excess=float(out["far_excess"]),
        floor=float(out["floor"]),
        window_metric=windows(energy).astype(float),
        excess_metric=windows(excess).astype(float),
        lag_energy=energy.astype(float),
        noburst_limit=cfg.glob.noburst_ratio * float(region) / (1 << sync_unit.NOBURST_SHIFT[antennas]),
        starts=out["starts"],
    )


# CORDIC
CORDIC_ITER = 16
CORDIC_GUARD = 6
CORDIC_TURN = 1 << 22
CORDIC_QUARTER = 1 << 20
CORDIC_INV_GAIN = 159188  # 1/K in 18 fraction bits
CORDIC_ATAN = [(math.floor(2.0**40 * math.atan(2.0**-k) / (2.0 * math.pi) + 0.5) + (1 << 17)) >> 18
               for k in range(CORDIC_ITER)]


def cordic_vector(i, q):
    """pyr_cordic_vec at IN_W 24, ANGLE_W 16, ITER 16: the angle in 1/65536 turn as a
    signed 16-bit value and the unsigned magnitude of a normalized (i, q)."""
    if i >= 0:
        x, y, z = i << CORDIC_GUARD, q << CORDIC_GUARD, 0
    elif q >= 0:
        x, y, z = q << CORDIC_GUARD, -i << CORDIC_GUARD, CORDIC_QUARTER
    else:
        x, y, z = -q << CORDIC_GUARD, i << CORDIC_GUARD, CORDIC_TURN - CORDIC_QUARTER

    for k in range(CORDIC_ITER):
        if y >= 0:
            x, y, z = x + (y >> k), y - (x >> k), (z + CORDIC_ATAN[k]) % CORDIC_TURN
        else:
            x, y, z = x - (y >> k), y + (x >> k), (z - CORDIC_ATAN[k]) % CORDIC_TURN

    angle = ((z + (1 << (CORDIC_GUARD - 1))) % CORDIC_TURN) >> CORDIC_GUARD
    angle = angle - ANGLE_STEPS if angle >= ANGLE_STEPS // 2 else angle
    magnitude = ((x * CORDIC_INV_GAIN + (1 << 23)) >> 24) % (1 << 24)
    return angle, magnitude


# CHANNEL ESTIMATOR
def _angle(vector):
    """Angle of a half correlation in 1/65536 turn, from the CORDIC after the normalizer,
    and the common blocks' bound of that angle against the exact one."""
    shift = chanest_unit.norm_shift(*vector)
    xs, ys = int(vector[0]) >> shift, int(vector[1]) >> shift
    if xs == 0 and ys == 0:
        return 0, 0.0
    return cordic_vector(xs, ys)[0], 1.0 + CORDIC_B / math.hypot(xs, ys)


def _wrap16(value):
    return ((int(value) + (1 << 15)) & 0xFFFF) - (1 << 15)


def estimate(samples, sres, tables, cfg):
    """Channel estimate as the unit forms it, with the CORDIC's bounds against the
    exact angle and magnitude kept as tolerances (freq_tol, cir_tol)."""
    unit = chanest_unit
    taps = tables.num_taps
    n_obs = P.MIDAMBLE_LEN + 1 - taps
    antennas = samples.shape[0]
    streams = 2 * antennas
    mod = MODULATIONS.index(sres.modulation)
    wi, wq = buffers(samples)

    word = tables.midamble_words()[sres.tsc]
    train = [1 - 2 * ((word >> b) & 1) for b in range(P.MIDAMBLE_LEN)]
    table = [[int(v) for v in row] for row in tables.pinv(sres.tsc, quantized=True)]

    def pinv(k, n):
        return table[k][n]

    # Placement search, then the training samples of the chosen start
    found = unit.search(wi, wq, sres.mid_start & unit.ADDR_MASK, sres.starts, mod, taps, word, pinv, antennas)
    mid_start = found["mid_start"]
    yi = np.zeros((streams, n_obs), dtype=np.int64)
    yq = np.zeros((streams, n_obs), dtype=np.int64)
    for j in range(2 * n_obs):
        addr = (mid_start + j) & unit.ADDR_MASK
        for a in range(antennas):
            di, dq = unit.derotate(int(wi[a, addr]), int(wq[a, addr]), addr, mod)
            yi[2 * a + (j & 1), j >> 1] = di
            yq[2 * a + (j & 1), j >> 1] = dq

    h_i, h_q, e_i, e_q, energy, x1, x2 = unit.fit(yi, yq, taps, n_obs, streams, train, pinv)

    # Covariance over the degrees of freedom
    recip = unit.recip_dof(taps)
    half = 1 << (unit.RECIP_SHIFT - 1)
    avg = np.zeros((streams, streams), dtype=complex)
    noise = np.zeros(streams, dtype=np.int64)
    for row in range(streams):
        for col in range(row, streams):
            re = int(np.dot(e_i[row], e_i[col]) + np.dot(e_q[row], e_q[col]))
            im = int(np.dot(e_q[row], e_i[col]) - np.dot(e_i[row], e_q[col]))
            are = (re * recip + half) >> unit.RECIP_SHIFT
            aim = (im * recip + half) >> unit.RECIP_SHIFT
            avg[row, col] = complex(are, aim)
            avg[col, row] = complex(are, -aim)
            if row == col:
                noise[row] = min(max(are, 0), unit.NOISE_MAX)
    noise_total = int(noise.sum())

    # The combiner sees the sums over the observations as mantissas under one exponent per job.
    sums = {}
    for r in range(streams):
        for c in range(r, streams):
            sums[(r, c)] = (int(np.dot(e_i[r], e_i[c]) + np.dot(e_q[r], e_q[c])),
                            int(np.dot(e_q[r], e_i[c]) - np.dot(e_i[r], e_q[c])))
    cov_exp, mant = unit.cov_block(sums)
    dof = n_obs - taps
    delivered = np.zeros((streams, streams), dtype=complex)
    for (r, c), (mre, mim) in mant.items():
        delivered[r, c] = complex(mre, mim) * 2.0**cov_exp / dof
        delivered[c, r] = complex(mre, -mim) * 2.0**cov_exp / dof

    # SNR and C/I
    if energy == 0:
        snr = DB_MIN
    elif noise_total == 0:
        snr = DB_MAX
    else:
        snr = sat16(log_db(energy) - log_db(noise_total))
    cir, cir_tol = snr, 0.0
    pairs = [(r, c) for r in range(streams) for c in range(r + 1, streams) if unit.pair_counted(antennas, r, c)]
    interference = 0
    if antennas > 1:
        bound = 0.0
        for r, c in pairs:
            are, aim = int(avg[r, c].real), int(avg[r, c].imag)
            shift = unit.norm_shift(are, aim)
            mag = cordic_vector(are >> shift, aim >> shift)[1]
            interference += mag << shift
            bound += (1.5 + mag * 2.0**-18) * (1 << shift)
        if energy == 0:
            cir = DB_MIN
        elif interference == 0:
            cir = DB_MAX
        else:
            cir = sat16(log_db(energy) - log_db(interference) + unit.cir_offset(antennas))
            cir_tol = 1.0 + P.DB_FRAC * 10.0 * math.log10(1.0 + bound / interference)

    # Frequency: four passes, each derotating by the step of the one before
    gain = unit.freq_gain(taps)
    freq = 0
    freq_tol = 0.0
    pass_i, pass_q = yi, yq
    for refinement in range(unit.REFINEMENTS + 1):
        if refinement:
            _, _, _, _, _, x1, x2 = unit.fit(pass_i, pass_q, taps, n_obs, streams, train, pinv)
        a1, t1 = _angle(x1)
        a2, t2 = _angle(x2)
        step = (_wrap16(a2 - a1) * gain + (1 << (unit.FREQ_SHIFT - 1))) >> unit.FREQ_SHIFT
        freq += step
        # The bound counts each angle's CORDIC error and, for a step that steers the next
        # pass, counts it again because the derotated samples move with it.
        doubt = t1 + t2 + 1.0
        freq_tol += (2.0 * doubt if refinement < unit.REFINEMENTS else doubt) * gain / (1 << unit.FREQ_SHIFT)
        if refinement < unit.REFINEMENTS:
            pass_i, pass_q = unit.derotate_samples(pass_i, pass_q, step, n_obs)

    h = (h_i[:streams, :taps] + 1j * h_q[:streams, :taps]) / CH_FRAC
    floor = float(noise.mean()) / NOISE_FRAC
    signal = float(energy) / NOISE_FRAC / streams
    return ChanResult(
        h=h,
        residual=(e_i + 1j * e_q) / CH_FRAC,
        covariance=delivered / NOISE_FRAC,
        noise=noise / NOISE_FRAC,
        signal=signal,
        noise_floor=floor,
        interference=(interference / NOISE_FRAC / len(pairs)) if pairs else floor,
        snr_db=snr / float(P.DB_FRAC),
        cir_db=cir / float(P.DB_FRAC),
        freq_hz=freq * P.BANK_RATE / 2.0**P.NCO_BITS,
        freq_word=int(freq),
        observations=(yi + 1j * yq) / CH_FRAC,
        snr_code=snr,
        cir_code=cir,
        cir_tol=cir_tol,
        freq_tol=freq_tol,
        noise_codes=noise,
        mid_start=mid_start,
        choice=found["choice"],
        residuals=np.array(found["residuals"], dtype=np.int64) if found["passes"] else None,
    )


def noise_db(noise_code, gain):
    """noise_db of the selector and combiner: a noise in 1/64 LSB^2, input referred."""
    if noise_code <= 0:
        return NOISE_ZERO
    return sat16(log_db(noise_code) - NOISE_FULL_SCALE - GAIN_DB * int(gain))
