"""Midamble search: modulation, TSC, LS placement, timing, no-burst and ambiguity."""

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
    start: int  # best window start, in lags
    peak_lag: int
    timing: float  # samples against nominal, positive is late
    timing_code: int  # 1/256 sample
    mid_start: int  # window sample of the first LS training sample, phase 0
    peak_energy: float  # best window energy
    region_energy: float  # energy of the region's samples
    window_metric: np.ndarray  # modulation x TSC x start
    lag_energy: np.ndarray  # modulation x TSC x lag


def region_start(nominal, tables, cfg):
    """Window sample correlated with the first reference symbol at lag 0."""
    return nominal + 2 * (tables.training_start + P.REF_OFFSET) - cfg.lag_nominal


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


def synchronize(window, tables, cfg):
    """Sync decision for one window (Window from stimulus or the scheduler)."""
    L = tables.num_taps
    span = 2 * L
    energy, r0 = lag_energies(window.samples, window.nominal, tables, cfg)
    starts = num_lags(cfg) - span + 1
    csum = np.concatenate([np.zeros(energy.shape[:2] + (1,)), np.cumsum(energy, axis=2)], axis=2)
    metric = csum[:, :, span : span + starts] - csum[:, :, :starts]

    # Ties go to GMSK, then the lower TSC, then the earlier start.
    flat = int(np.argmax(metric))
    m, t, s = np.unravel_index(flat, metric.shape)
    best = metric[m, t, s]
    e = energy[m, t]
    peak = s + int(np.argmax(e[s : s + span]))

    delta = 0.0
    if 0 < peak < len(e) - 1:
        den = e[peak - 1] - 2.0 * e[peak] + e[peak + 1]
        if den < 0.0:
            delta = 0.5 * (e[peak - 1] - e[peak + 1]) / den
            delta = min(max(delta, -0.5), 0.5)
    timing = peak + delta - cfg.lag_nominal - 0.5 * window.half_sample
    timing_code = int(np.clip(np.round(timing * P.TIME_FRAC), -(1 << 15), (1 << 15) - 1))

    # No burst when the best window energy is at most ratio/4 times the energy of
    # the region's samples (96 per antenna), the sync unit's rule without its
    # fixed-point scaling.
    n_region = num_lags(cfg) + 2 * (P.REF_LEN - 1)
    lo = max(r0, 0)
    hi = min(r0 + n_region, window.samples.shape[-1])
    region = float(np.sum(np.abs(window.samples[:, lo:hi]) ** 2))
    no_burst = best <= cfg.glob.noburst_ratio / 4.0 * region
    far = np.abs(np.arange(starts) - s) >= span
    ambiguous = bool(np.any(metric[m, t, far] >= cfg.glob.ambiguity_ratio / 256.0 * best))

    mid_start = r0 + s + 2 * (L - 1 - P.REF_OFFSET)
    return SyncResult(
        no_burst=bool(no_burst),
        ambiguous=ambiguous and not no_burst,
        modulation=MODULATIONS[m],
        tsc=int(t),
        start=int(s),
        peak_lag=int(peak),
        timing=float(timing),
        timing_code=timing_code,
        mid_start=int(mid_start),
        peak_energy=float(best),
        region_energy=region,
        window_metric=metric,
        lag_energy=energy,
    )
