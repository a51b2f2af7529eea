"""Back end of the receiver: one capture window in, one record out."""

from dataclasses import dataclass, replace

import numpy as np

from . import params as P
from . import chanest, combiner, demap, equalizer, fixed, prefilter, sync
from .stimulus import Window

FULL_SCALE_DB = 20.0 * np.log10(float(1 << (P.IQ_BITS - 1)))


@dataclass
class JobDesc:
    """What the scheduler latches for a window (job_desc_t)."""

    carrier: int = 0
    frame: int = 0
    slot: int = 0
    nominal: int = 40
    half_sample: int = 0
    timestamp: int = 0
    gain: int = 0
    clip_count: int = 0
    power_db: float = 0.0  # input-referred window power, dB full scale
    nco_freq: int = 0
    table_bank: int = 0
    ring: int = 0
    settings_changed: bool = False
    stall: bool = False
    sequence: int = 0
    guard_open: int = None  # window samples of the slot's guard strobes, None for no gating
    guard_close: int = None


@dataclass
class BurstResult:
    record: demap.Record
    sync: sync.SyncResult
    chan: chanest.ChanResult = None
    comb: combiner.CombResult = None
    pre_right: prefilter.Prefilter = None
    pre_left: prefilter.Prefilter = None
    points: np.ndarray = None  # hard decisions per burst symbol, -1 where not equalized
    hard_bits: np.ndarray = None  # data bits in record order
    soft: np.ndarray = None  # float soft values in record order
    sigma2_out: float = 0.0

    @property
    def steers_loops(self):
        r = self.record
        return not (r.no_burst or r.ambiguous or r.low_quality)


def process(samples, job, tables, cfg):
    """Run sync, estimation, combining, prefilter, equalizer and demapper on one window."""
    window = Window(samples, job.nominal, job.half_sample)
    rec = demap.Record(
        carrier=job.carrier,
        frame=job.frame,
        slot=job.slot,
        num_taps=tables.num_taps,
        ring=job.ring,
        clipped=job.clip_count > 0,
        settings_changed=job.settings_changed,
        stall=job.stall,
        gain=job.gain,
        clip_count=job.clip_count,
        sequence=job.sequence,
        timestamp=job.timestamp,
        nco_freq=job.nco_freq,
        power=chanest.db_code(job.power_db),
        evm=demap.NO_VALUE,
    )

    # SYNC
    sres = sync.synchronize(window, tables, cfg)
    rec.tsc = sres.tsc
    rec.modulation = sres.modulation
    rec.timing = sres.timing_code
    rec.no_burst = sres.no_burst
    rec.ambiguous = sres.ambiguous
    if sres.no_burst:
        return BurstResult(record=rec, sync=sres)

    # CHANNEL ESTIMATE AND PRESENCE
    # A job found empty leaves like one that sync rejected.
    ch = chanest.estimate(samples, sres, tables, cfg)
    sres = placed(sres, ch)
    found, limit, fit_limit = chanest.presence(sres, ch, cfg)
    sres = replace(sres, noburst_limit=limit, fit_limit=fit_limit)
    if not found:
        sres = replace(sres, no_burst=True, ambiguous=False, found_empty=True)
        rec.no_burst = True
        rec.ambiguous = False
        return BurstResult(record=rec, sync=sres)
    rec.snr = chanest.db_code(ch.snr_db)
    rec.cir = chanest.db_code(ch.cir_db)
    rec.freq_error = ch.freq_word
    rec.low_quality = ch.snr_db < cfg.glob.loop_quality / 4.0
    rec.loops_updated = not (rec.ambiguous or rec.low_quality)
    return finish(samples, job, rec, sres, ch, tables, cfg)


def placed(sres, ch):
    """The sync result as the channel estimator passes it on, at the start it chose. The
    combiner, prefilter and demapper must be given this one."""
    return replace(sres, start=sres.start + ch.choice, starts=0, mid_start=ch.mid_start)


def finish(samples, job, rec, sres, ch, tables, cfg, comb=None, equalize=equalizer.ddfse):
    """Combiner or selector, prefilter, equalizer and demapper on a window that holds a burst.
    A study can pass its own combiner result or equalizer."""
    # COMBINER OR SELECTOR
    if comb is None:
        loaded = loaded_window(samples, job)
        if cfg.mon4:
            comb = combiner.combine(loaded, sres, ch, tables, cfg)
        else:
            comb = combiner.select(loaded, sres, ch, tables, cfg)

    # Noise referred to the input like the power: the selected stream's residual
    # (MON1) or the mean of the streams' (MON4), on the 12-bit full scale.
    noise = comb.sigma2 if not cfg.mon4 else ch.noise_floor
    rec.noise = chanest.db_code(chanest.to_db(noise) - FULL_SCALE_DB - job.gain * P.GAIN_STEP_DB)
    if ch.noise_codes is not None:
        codes = ch.noise_codes
        rec.noise = fixed.noise_db(int(codes.sum()) >> 3 if cfg.mon4 else int(codes[comb.stream]), job.gain)

    # PREFILTER
    L = tables.num_taps
    t0 = tables.training_start
    n_burst = tables.burst_length
    pre_r = prefilter.design(comb.c, comb.sigma2)
    pre_l = prefilter.design(prefilter.reverse_channel(comb.c), comb.sigma2)
    right_syms = np.arange(t0, n_burst)
    left_syms = np.arange(t0 - 1, -1, -1)
    y_right = prefilter.filter_right(comb.z, pre_r.f, right_syms)
    y_left = prefilter.filter_left(comb.z, pre_l.f, left_syms, L)

    # EQUALIZER, BOTH HALVES FROM THE MIDAMBLE OUTWARD
    train = combiner.training_points(tables, sres.tsc)
    mod = sres.modulation
    known_r = [int(train[P.MIDAMBLE_LEN - 1 - k]) for k in range(L)]
    known_l = [int(train[k]) for k in range(L)]
    eq_r = equalize(y_right[P.MIDAMBLE_LEN :], pre_r.b, known_r, mod)
    eq_l = equalize(y_left, pre_l.b, known_l, mod)

    points = np.full(n_burst, -1, dtype=int)
    points[t0 : t0 + P.MIDAMBLE_LEN] = train
    points[t0 + P.MIDAMBLE_LEN :] = eq_r.decisions
    points[left_syms] = eq_l.decisions
    states = len(equalizer.alphabet(mod))
    metrics = np.zeros((n_burst, states))
    metrics[t0 + P.MIDAMBLE_LEN :] = eq_r.metrics
    metrics[left_syms] = eq_l.metrics
    errs = np.zeros(n_burst)
    errs[t0 + P.MIDAMBLE_LEN :] = eq_r.errors
    errs[left_syms] = eq_l.errors

    # DEMAPPER AND MEASUREMENTS
    data = tables.data_indices()
    sigma2_out = 0.5 * (pre_r.sigma2 + pre_l.sigma2)
    _, soft_f, soft_codes = demap.soft_values(metrics[data], tables, mod, sigma2_out, cfg.glob.soft_scale, points[data])
    hard = np.concatenate([demap.point_bits(points[n], tables, mod) for n in data]).astype(int)
    half = P.MIDAMBLE_LEN // 2
    y_mid = np.concatenate(
        [prefilter.filter_left(comb.z, pre_l.f, np.arange(t0, t0 + half), L), y_right[half : P.MIDAMBLE_LEN]]
    )
    rec.training_errors, slice_sum = demap.training_slices(y_mid, pre_l.b, pre_r.b, tables, sres.tsc, mod)
    rec.evm = demap.evm_code(errs[data], slice_sum, P.MIDAMBLE_LEN, mod)
    rec.soft = soft_codes
    rec.hard_bits = hard
    rec.soft_float = soft_f
    return BurstResult(
        record=rec,
        sync=sres,
        chan=ch,
        comb=comb,
        pre_right=pre_r,
        pre_left=pre_l,
        points=points,
        hard_bits=hard,
        soft=soft_f,
        sigma2_out=sigma2_out,
    )


def loaded_window(samples, job):
    """The window as the loader passes it on. Samples outside the slot's guard strobes are
    zeroed, to keep a neighbouring slot at its own gain out of the burst."""
    if job.guard_open is None:
        return samples
    loaded = np.array(samples, copy=True)
    loaded[:, : max(job.guard_open, 0)] = 0
    loaded[:, max(job.guard_close, 0) :] = 0
    return loaded


def job_for_window(window, **fields):
    return JobDesc(nominal=window.nominal, half_sample=window.half_sample, **fields)
