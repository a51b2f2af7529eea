"""Midamble search: modulation, TSC, candidate LS windows, timing, no-burst and ambiguity."""

from dataclasses import dataclass

import numpy as np

from . import params as P
from .stimulus import GMSK, PSK8, ROTATION

MODULATIONS = (GMSK, PSK8)


def derotate(samples, modulation):
    """Remove the per-symbol rotation; the phase reference is window sample 0."""
    k = np.arange(samples.shape[-1])
    return samples * np.exp(-0.5j * ROTATION[modulation] * k)


@dataclass
class SyncResult:
    no_burst: bool
    ambiguous: bool
    modulation: str
    tsc: int
    start: int  # first candidate LS window start, in lags
    peak_lag: int
    timing: float  # samples against nominal, positive is late
    timing_code: int  # 1/256 sample
    mid_start: int  # window sample of the first LS training sample, phase 0, at start
    peak_energy: float  # best window of excess energy
    region_energy: float  # energy of the region's samples
    far_excess: float  # excess over the far floor, 7 symbols or more from the peak
    floor: float  # noise floor under every lag energy
    window_metric: np.ndarray  # windows of plain energy, modulation x TSC x start
    excess_metric: np.ndarray  # windows of excess energy, modulation x TSC x start
    lag_energy: np.ndarray  # modulation x TSC x lag
    noburst_limit: float = None  # best excess window at or below this is no burst
    found_empty: bool = False  # passed by sync, found empty by the channel estimator
    fit_limit: float = None  # the channel estimator's fit test, on the scale of noburst_limit
    starts: int = 0  # candidate starts after start, for the channel estimator's search


# The floor under the lag energies is a fixed multiple of the mean lag energy of a
# wrong hypothesis (26/96 of the region energy per lag), by antenna count, and the
# no-burst pre-screen carries a factor by antenna count too. Both are the sync
# unit's constants: floor E_R * gain / 2^10 and 2^shift W* <= ratio E_R on lag
# energies scaled by 1/16. The channel estimator makes the final decision.
FLOOR_GAIN = {1: 69, 4: 35}
FAR_LAGS = 14
FAR_FLOOR_SCALE = 3.0 / 8192.0
FAR_FLOOR_BASE = 128.0
NOBURST_SHIFT = {1: 8, 4: 9}


def sidelobe_factor(reference, distance):
    """u(d)^2: twice the larger autocorrelation sidelobe at the two symbol shifts next to a lag
    distance d, plus round(sqrt(d / 2)) for the data under the shifted reference."""
    n = len(reference)

    def side(k):
        return abs(float(np.dot(reference[: n - k], reference[k:]))) if k < n else 0.0

    u = 2.0 * max(side(distance // 2), side((distance + 1) // 2)) + np.floor(np.sqrt(distance / 2.0) + 0.5)
    return u * u


def region_start(nominal, tables, cfg):
    """Window sample correlated with the first reference symbol at lag 0."""
    return nominal + 2 * (tables.training_start + P.REF_OFFSET) - cfg.lag_nominal


def reference_symbols(tables, tsc):
    return tables.midambles[tsc, P.REF_OFFSET : P.REF_OFFSET + P.REF_LEN].astype(float)


def num_lags(cfg):
    return 2 * 2 * P.SEARCH_SYMBOLS + 1 + cfg.extra_lags


def lag_energies(samples, nominal, tables, cfg):
    """Energy summed over antennas for every modulation, TSC and lag."""
    r0 = region_start(nominal, tables, cfg)
    lags = num_lags(cfg)
    refs = tables.midambles[:, P.REF_OFFSET : P.REF_OFFSET + P.REF_LEN].astype(float)
    n = samples.shape[-1]
    idx = r0 + np.arange(lags)[:, None] + 2 * np.arange(P.REF_LEN)[None, :]
    valid = (idx >= 0) & (idx < n)
    idx_c = np.clip(idx, 0, n - 1)
    out = np.zeros((len(MODULATIONS), P.NUM_TSC, lags))
    for m, mod in enumerate(MODULATIONS):
        z = derotate(samples, mod)
        taken = z[:, idx_c] * valid[None, :, :]  # antennas x lags x ref
        corr = np.einsum("alr,tr->atl", taken, refs)
        out[m] = np.sum(np.abs(corr) ** 2, axis=0)
    return out, r0


def candidate_starts(energy, span):
    """The first largest lag of a pass and the first and last window start that hold it."""
    peak = int(np.argmax(energy))
    return peak, max(peak - span + 1, 0), min(peak, len(energy) - span)


def fit_timing(energy, peak, half_sample, cfg):
    """Timing of a peak lag, refined by a parabola through the log energies of the
    peak and its neighbours, in samples and in 1/256 sample."""
    delta = 0.0
    if 0 < peak < len(energy) - 1:
        level = np.log(np.maximum(energy[peak - 1 : peak + 2], 1e-30))
        a = max(level[1] - level[0], 0.0)
        b = max(level[1] - level[2], 0.0)
        if a + b > 0.0:
            delta = 0.5 * (a - b) / (a + b)
    value = peak + delta - cfg.lag_nominal - 0.5 * half_sample
    return value, int(np.clip(np.round(value * P.TIME_FRAC), -(1 << 15), (1 << 15) - 1))


def synchronize(window, tables, cfg):
    """Sync decision for one window (Window from stimulus or the scheduler)."""
    if cfg.integer_back_end:
        from . import fixed

        return fixed.synchronize(window, tables, cfg)
    L = tables.num_taps
    span = 2 * L
    antennas = window.samples.shape[0]
    energy, r0 = lag_energies(window.samples, window.nominal, tables, cfg)
    lags = num_lags(cfg)
    starts = lags - span + 1

    n_region = lags + 2 * (P.REF_LEN - 1)
    lo = max(r0, 0)
    hi = min(r0 + n_region, window.samples.shape[-1])
    region = float(np.sum(np.abs(window.samples[:, lo:hi]) ** 2))

    def windows(values):
        csum = np.concatenate([np.zeros(values.shape[:-1] + (1,)), np.cumsum(values, axis=-1)], axis=-1)
        return csum[..., span : span + starts] - csum[..., :starts]

    # Rotation and TSC from the excess over the floor. Ties go to GMSK, then the lower TSC.
    floor = FLOOR_GAIN[antennas] / 64.0 * region
    excess = np.maximum(energy - floor, 0.0)
    metric = windows(excess)
    pass_best = metric.max(axis=2)
    m, t = np.unravel_index(int(np.argmax(pass_best)), pass_best.shape)
    best = float(pass_best[m, t])

    # Timing from the largest lag. The channel estimator chooses the LS window among the
    # starts that hold it.
    plain = windows(energy)
    e = energy[m, t]
    peak, s, last = candidate_starts(e, span)
    timing, timing_code = fit_timing(e, peak, window.half_sample, cfg)

    limit = cfg.glob.noburst_ratio * 16.0 / (1 << NOBURST_SHIFT[antennas]) * region
    no_burst = best <= limit
    # Far excess over a floor that follows the chosen midamble's sidelobes, against 1/512 of the ratio
    distance = np.abs(np.arange(lags) - peak)
    far = distance >= FAR_LAGS
    reference = reference_symbols(tables, t)
    factor = np.array([sidelobe_factor(reference, d) for d in distance[far]])
    far_floor = floor + e[peak] * FAR_FLOOR_SCALE * (factor + FAR_FLOOR_BASE)
    far_excess = float(np.sum(np.maximum(e[far] - far_floor, 0.0)))
    ambiguous = 512.0 * far_excess >= cfg.glob.ambiguity_ratio * best

    mid_start = r0 + s + 2 * (L - 1 - P.REF_OFFSET)
    return SyncResult(
        no_burst=bool(no_burst),
        ambiguous=bool(ambiguous) and not no_burst,
        modulation=MODULATIONS[m],
        tsc=int(t),
        start=int(s),
        peak_lag=int(peak),
        timing=float(timing),
        timing_code=timing_code,
        mid_start=int(mid_start),
        peak_energy=best,
        region_energy=region,
        far_excess=far_excess,
        floor=floor,
        window_metric=plain,
        excess_metric=metric,
        lag_energy=energy,
        noburst_limit=limit,
        starts=int(last - s),
    )
