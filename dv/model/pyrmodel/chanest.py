"""LS channel estimate per stream, residual covariance, SNR, C/I and frequency error."""

import math
from dataclasses import dataclass

import numpy as np

from . import params as P
from .sync import derotate
from .tables import ls_matrix


@dataclass
class ChanResult:
    h: np.ndarray  # streams x L, stream = 2 * antenna + phase
    residual: np.ndarray  # streams x observations
    covariance: np.ndarray  # streams x streams
    noise: np.ndarray  # residual power per stream
    signal: float  # mean tap energy per stream
    noise_floor: float
    interference: float
    snr_db: float
    cir_db: float
    freq_hz: float
    freq_word: int
    observations: np.ndarray  # streams x observations, derotated training samples
    # Integer mode only: record codes, the bounds that the CORDIC leaves on the unit's
    # C/I and frequency against ours, and the noise per stream in 1/64 LSB^2
    snr_code: int = None
    cir_code: int = None
    cir_tol: float = 0.0
    freq_tol: float = 0.0
    noise_codes: np.ndarray = None
    # Placement: the window the estimate was made on, the chosen candidate and R(c) per candidate
    mid_start: int = None
    choice: int = 0
    residuals: np.ndarray = None


def to_db(x, floor=1e-30):
    return 10.0 * math.log10(max(float(x), floor))


def db_code(value_db):
    return int(np.clip(np.round(value_db * P.DB_FRAC), -(1 << 15), (1 << 15) - 1))


def training_samples(z, mid_start, num_taps):
    """Derotated samples at training symbols L-1 .. 25 for both phases of every antenna."""
    obs = P.MIDAMBLE_LEN - num_taps + 1
    n = z.shape[-1]
    rows = []
    for a in range(z.shape[0]):
        for p in range(2):
            idx = mid_start + p + 2 * np.arange(obs)
            ok = (idx >= 0) & (idx < n)
            row = np.zeros(obs, dtype=complex)
            row[ok] = z[a, idx[ok]]
            rows.append(row)
    return np.array(rows)


def offset_samples(z, mid_start, offset, num_taps):
    """Derotated samples mid_start + offset + 2n of every antenna, one sample phase."""
    obs = P.MIDAMBLE_LEN - num_taps + 1
    idx = mid_start + offset + 2 * np.arange(obs)
    ok = (idx >= 0) & (idx < z.shape[-1])
    rows = np.zeros((z.shape[0], obs), dtype=complex)
    rows[:, ok] = z[:, idx[ok]]
    return rows


def least_residual(z, mid_start, starts, pinv, a, num_taps):
    """First candidate c of least R(c) = Q(c) + Q(c + 1), Q(q) the LS residual energy of
    every antenna at sample offset q, and R(c) for c = 0 .. starts."""
    q = np.zeros(starts + 2)
    for offset in range(starts + 2):
        y = offset_samples(z, mid_start, offset, num_taps)
        q[offset] = float(np.sum(np.abs(y - (y @ pinv.T) @ a.T) ** 2))
    residuals = q[:-1] + q[1:]
    return int(np.argmin(residuals)), residuals


REFINEMENTS = 3


def half_correlation_frequency(y, h, midamble, num_taps):
    """Phase step between the first and second half of the training correlation."""
    a = ls_matrix(midamble, num_taps)
    recon = h @ a.T  # streams x observations
    obs = y.shape[1]
    half = obs // 2
    first = np.sum(y[:, :half] * np.conj(recon[:, :half]))
    second = np.sum(y[:, obs - half :] * np.conj(recon[:, obs - half :]))
    distance = obs - half  # symbols between the half centres
    step = np.angle(second * np.conj(first))
    return step / (2.0 * math.pi * distance * P.SYMBOL_TIME)


def refined_frequency(y, h, pinv, midamble, num_taps):
    """The first estimate, then two refinements that derotate y about the centre of the
    observation by the estimate so far, fit the taps again and add what rotation is left."""
    obs = y.shape[1]
    streams = y.shape[0]
    t = np.arange(obs)[None, :] + 0.5 * (np.arange(streams) % 2)[:, None] - 0.5 * (obs - 1)
    freq = half_correlation_frequency(y, h, midamble, num_taps)
    for _ in range(REFINEMENTS):
        yd = y * np.exp(-2j * math.pi * freq * P.SYMBOL_TIME * t)
        freq += half_correlation_frequency(yd, yd @ pinv.T, midamble, num_taps)
    return freq


# PRESENCE DECISION
# The units' constants: a job that sync passed holds a burst when 2^A M* > ratio E_R or
# Q M* > ratio N_tot, with M* on lag energies scaled by 1/16 and N_tot in 1/64 LSB^2.
STRICT_SHIFT = {1: 5, 4: 7}
AMBIGUOUS_SHIFT = {1: 6, 4: 7}
PRESENCE_GAIN = {1: 48, 4: 64}
FIT_MARGIN = 1.41  # 1.5 dB, the doubt of a residual noise in a record not in step
LAG_SCALE = 16.0
NOISE_SCALE = 64.0


def presence(sres, chan, cfg):
    """The channel estimator's decision on a job that sync passed: whether it holds a
    burst, and the best excess window at or below which the job as a whole has none."""
    antennas = chan.observations.shape[0] // 2
    ratio = cfg.glob.noburst_ratio
    if chan.noise_codes is not None:
        from . import fixed

        peak = int(sres.peak_energy)
        noise_total = int(chan.noise_codes.sum())
        found = fixed.chanest_unit.present(peak, int(sres.region_energy), noise_total, ratio, antennas,
                                           sres.ambiguous)
        shift = fixed.chanest_unit.strict_shift(antennas, sres.ambiguous)
        strict_limit = ratio * float(sres.region_energy) / (1 << shift)
        fitted_limit = ratio * float(noise_total) / fixed.chanest_unit.PRESENCE_GAIN[antennas]
    else:
        peak = sres.peak_energy / LAG_SCALE
        noise_total = NOISE_SCALE * float(np.sum(chan.noise))
        shift = AMBIGUOUS_SHIFT[antennas] if sres.ambiguous else STRICT_SHIFT[antennas]
        strict_limit = ratio * sres.region_energy / (1 << shift)
        fitted_limit = ratio * noise_total / PRESENCE_GAIN[antennas]
        found = peak > strict_limit or peak > fitted_limit
    # On the scale of the sync result's own limit. The fit test's limit goes with it for the
    # wider margin that a record not in step gets on that test.
    scale = 1.0 if chan.noise_codes is not None else LAG_SCALE
    limit = max(sres.noburst_limit, scale * min(strict_limit, fitted_limit))
    return bool(found), limit, scale * fitted_limit


def estimate(samples, sync, tables, cfg, quantized_pinv=False):
    if cfg.integer_back_end:
        from . import fixed

        return fixed.estimate(samples, sync, tables, cfg)
    L = tables.num_taps
    z = derotate(samples, sync.modulation)
    pinv = tables.pinv(sync.tsc, quantized=quantized_pinv)
    if quantized_pinv:
        pinv = pinv / float(1 << P.PINV_FRAC)
    a = ls_matrix(tables.midambles[sync.tsc], L)

    # Placement search over the candidate starts
    choice, residuals = 0, None
    if sync.starts > 0:
        choice, residuals = least_residual(z, sync.mid_start, sync.starts, pinv, a, L)
    mid_start = sync.mid_start + choice

    y = training_samples(z, mid_start, L)
    h = y @ pinv.T
    resid = y - h @ a.T
    dof = max(y.shape[1] - L, 1)
    cov = resid @ resid.conj().T / dof
    noise = np.real(np.diag(cov)).copy()

    streams = y.shape[0]
    antennas = streams // 2
    signal = float(np.mean(np.sum(np.abs(h) ** 2, axis=1)))
    floor = float(np.mean(noise))
    if antennas > 1:
        cross = [abs(cov[2 * i + p, 2 * j + p]) for p in range(2) for i in range(antennas) for j in range(i + 1, antennas)]
        interference = float(np.mean(cross))
    else:
        interference = floor
    freq = refined_frequency(y, h, pinv, tables.midambles[sync.tsc], L)
    return ChanResult(
        h=h,
        residual=resid,
        covariance=cov,
        noise=noise,
        signal=signal,
        noise_floor=floor,
        interference=interference,
        snr_db=to_db(signal / max(floor, 1e-30)),
        cir_db=to_db(signal / max(interference, 1e-30)),
        freq_hz=float(freq),
        freq_word=P.hz_to_nco(freq),
        observations=y,
        mid_start=int(mid_start),
        choice=choice,
        residuals=residuals,
    )
