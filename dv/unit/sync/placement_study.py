#!/usr/bin/env python3
"""LS placement rules compared on the bit-exact sync and channel estimator, through the
receiver model: bit errors at Es/N0 30 dB and the target's figures at Eb/N0 3 dB.

usage: placement_study.py [--antennas 1,4] [--count N] [--seed N] [--cells a,b] [--rules a,b]
"""

import argparse
import math
import sys
import time
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import numpy as np

from pyrmodel import params as P, stimulus, receiver, chanest, fixed, sync as syncmod
from pyrmodel.tables import Tables

model = fixed.sync_unit

# LATE5 PROFILE
# A -10 dB path 5 symbols before the 0 dB path.
stimulus.PROFILES.setdefault("late5", stimulus.Profile("late5", (0.0, 5.0), (-10.0, 0.0), (0.0, 6.0)))

# CELLS
# name: profile, modulation, Es/N0 (30) or Eb/N0 (3), fading, range of the main path in symbols
# against nominal, count weight. A 30 dB cell counts bit errors, a 3 dB cell the target's figures.
# The empty cell holds only the noise of a 3 dB burst, so its "found" is the false-alarm rate.
CELLS = {
    "late5_mid": ("late5", stimulus.PSK8, 30, "phase", (-0.5, 5.5), 1.0),
    "late5_edge": ("late5", stimulus.PSK8, 30, "phase", (5.0, 8.0), 1.0),
    "late5_gmsk": ("late5", stimulus.GMSK, 30, "phase", (-0.5, 8.0), 0.5),
    "single_30": ("single", stimulus.PSK8, 30, "phase", (-8.0, 8.0), 0.5),
    "two_path_30": ("two_path", stimulus.PSK8, 30, "phase", (-3.0, 6.0), 0.5),
    "urban6_30": ("urban6", stimulus.PSK8, 30, "phase", (-3.0, 6.0), 0.5),
    "weak_lead_30": ("weak_lead", stimulus.PSK8, 30, "phase", (-3.0, 6.0), 0.5),
    "target": ("single", None, 3, "static", (-8.0, 8.0), 2.0),
    "two_path_3": ("two_path", None, 3, "rayleigh", (-5.0, 7.0), 1.0),
    "urban6_3": ("urban6", None, 3, "rayleigh", (-5.0, 7.0), 1.0),
    "weak_lead_3": ("weak_lead", None, 3, "rayleigh", (-5.0, 7.0), 1.0),
    "late5_3": ("late5", None, 3, "rayleigh", (-3.0, 8.0), 1.0),
    "empty": ("single", None, 3, "static", (-8.0, 8.0), 10.0),
}


def main_path(profile):
    """Delay of the strongest path of a profile, in symbols."""
    p = stimulus.PROFILES[profile]
    return p.delays[int(np.argmax(p.powers_db))]


def draw_paths(profile, rng=None, fading="rayleigh", angle=0.0):
    """The model's paths, plus "phase": the profile's powers, each path with its own phase."""
    if fading != "phase":
        return _draw_paths(profile, rng, fading, angle)
    powers = profile.powers()
    offsets = profile.angle_offsets()
    return [stimulus.Path(float(d), complex(math.sqrt(p) * np.exp(1j * rng.uniform(0, 2 * math.pi))), angle + offsets[i])
            for i, (d, p) in enumerate(zip(profile.delays, powers))]


_draw_paths = stimulus.draw_paths
stimulus.draw_paths = draw_paths


# RULES
# Each rule gives the LS window start from the chosen pass's lag energies e, the noise floor
# T and the window length D. l_g is the first lag of the largest energy E*, and
# T_P = T + (E* >> shift) a floor relative to it.
def plain_windows(e, span):
    csum = np.concatenate([[0], np.cumsum(e)])
    return csum[span:] - csum[:-span]


def rule_present(e, floor, span):
    """First start of the largest plain window."""
    return int(np.argmax(plain_windows(e, span)))


def visible(e, floor, span, shift):
    """l_g, the starts that hold it, and the first and last lag at or above T_P within
    D - 1 lags of it."""
    g = int(np.argmax(e))
    level = floor + (int(e[g]) >> shift)
    near = np.arange(max(g - span + 1, 0), min(g + span, len(e)))
    above = near[e[near] >= level]
    lead = int(above[0]) if len(above) else g
    trail = int(above[-1]) if len(above) else g
    return g, max(0, g - span + 1), min(g, len(e) - span), lead, trail, level


def rule_excess(shift, tie):
    """Largest window of excess over T_P among the starts that hold l_g, ties to the first,
    the last or the centre of the tie range."""
    def place(e, floor, span):
        g, lo, hi, _, _, level = visible(e, floor, span, shift)
        w = plain_windows(np.maximum(e - level, 0), span)[lo : hi + 1]
        best = np.flatnonzero(w == w.max())
        first, last = lo + int(best[0]), lo + int(best[-1])
        return {"first": first, "last": last, "centre": (first + last) // 2}[tie]
    return place


def rule_lead(shift, margin):
    """Leading edge: margin lags before the first lag at T_P, but never so early that a lag
    at T_P after l_g is dropped."""
    def place(e, floor, span):
        _, lo, hi, lead, trail, _ = visible(e, floor, span, shift)
        return min(max(lead - margin, trail - span + 1, lo), hi)
    return place


def rule_trail(shift, margin):
    """Trailing edge: the window ends margin lags after the last lag at T_P, but never so
    late that a lag at T_P before l_g is dropped."""
    def place(e, floor, span):
        _, lo, hi, lead, trail, _ = visible(e, floor, span, shift)
        return min(max(min(trail + margin - span + 1, lead), lo), hi)
    return place


def rule_tilt(shift, tolerance):
    """Plain window among the starts that hold l_g, the first start within E* >> tolerance
    of the largest, which favours room before the peak."""
    def place(e, floor, span):
        g, lo, hi, _, _, _ = visible(e, floor, span, shift)
        w = plain_windows(e, span)[lo : hi + 1]
        return lo + int(np.flatnonzero(w >= w.max() - (int(e[g]) >> tolerance))[0])
    return place


def rule_span(shift, before, after):
    """Plain window among the starts that hold the lags at T_P with their margins; where they
    do not fit, the window is centred on them."""
    def place(e, floor, span):
        g, lo, hi, lead, trail, _ = visible(e, floor, span, shift)
        first = max(trail + after - span + 1, 0)
        last = min(lead - before, len(e) - span)
        if first > last:
            return min(max((first + last) >> 1, lo), hi)
        return first + int(np.argmax(plain_windows(e, span)[first : last + 1]))
    return place


def rule_hold(shift, margins):
    """Plain window among the starts that hold the lags at T_P with the widest margins that
    fit, or among the starts that hold l_g where those lags do not fit at all."""
    def place(e, floor, span):
        g, lo, hi, lead, trail, _ = visible(e, floor, span, shift)
        for before, after in margins:
            first = max(trail + after - span + 1, 0)
            last = min(lead - before, len(e) - span)
            if first <= last:
                lo, hi = first, last
                break
        return lo + int(np.argmax(plain_windows(e, span)[lo : hi + 1]))
    return place


def hold_candidates(e, floor, span, shift=4, margins=((1, 1), (0, 0))):
    """The candidate starts of hold/16 1:1, before the plain window chooses among them."""
    g, lo, hi, lead, trail, _ = visible(e, floor, span, shift)
    for before, after in margins:
        first = max(trail + after - span + 1, 0)
        last = min(lead - before, len(e) - span)
        if first <= last:
            return first, last
    return lo, hi


def residual_energy(samples, sres, start, tables):
    """Sum of |y - A h|^2 over every stream of the integer LS fit at one start."""
    unit = fixed.chanest_unit
    taps = tables.num_taps
    n_obs = P.MIDAMBLE_LEN + 1 - taps
    antennas = samples.shape[0]
    wi, wq = fixed.buffers(samples)
    mod = 0 if sres.modulation == stimulus.GMSK else 1
    mid = (sres.mid_start - sres.start + start) & unit.ADDR_MASK
    y = np.zeros((2 * antennas, n_obs), dtype=np.int64)
    yq = np.zeros_like(y)
    for j in range(2 * n_obs):
        addr = (mid + j) & unit.ADDR_MASK
        for a in range(antennas):
            di, dq = unit.derotate(int(wi[a, addr]), int(wq[a, addr]), addr, mod)
            y[2 * a + (j & 1), j >> 1] = di
            yq[2 * a + (j & 1), j >> 1] = dq
    pinv = np.array(tables.pinv(sres.tsc, quantized=True), dtype=np.int64)[:taps, :n_obs]
    word = tables.midamble_words()[sres.tsc]
    train = np.array([1 - 2 * ((word >> b) & 1) for b in range(P.MIDAMBLE_LEN)], dtype=np.int64)
    a = np.array([[train[taps - 1 + n - k] for k in range(taps)] for n in range(n_obs)], dtype=np.int64)
    half = 1 << (unit.PINV_SHIFT - 1)
    hi = np.clip((y @ pinv.T + half) >> unit.PINV_SHIFT, -32768, 32767)
    hq = np.clip((yq @ pinv.T + half) >> unit.PINV_SHIFT, -32768, 32767)
    ei = np.clip(y - hi @ a.T, -32768, 32767)
    eq = np.clip(yq - hq @ a.T, -32768, 32767)
    return int(np.sum(ei * ei) + np.sum(eq * eq))


RULES = {"present": rule_present}
for _shift in (6, 5, 4, 3):
    for _tie in ("first", "last", "centre"):
        RULES[f"excess/{1 << _shift} {_tie}"] = rule_excess(_shift, _tie)
for _shift in (5, 4):
    for _margin in (1, 2):
        RULES[f"lead/{1 << _shift} -{_margin}"] = rule_lead(_shift, _margin)
    RULES[f"trail/{1 << _shift} +1"] = rule_trail(_shift, 1)
for _tolerance in (4, 3):
    RULES[f"tilt/{1 << _tolerance}"] = rule_tilt(4, _tolerance)
for _before, _after in ((1, 1), (2, 2), (2, 1)):
    RULES[f"span/16 {_before}:{_after}"] = rule_span(4, _before, _after)
RULES["hold/16 2:1"] = rule_hold(4, ((2, 1), (1, 1), (0, 0)))
RULES["hold/8 2:1"] = rule_hold(3, ((2, 1), (1, 1), (0, 0)))
RULES["hold/16 1:1"] = rule_hold(4, ((1, 1), (0, 0)))
RULES["model"] = None  # least LS residual R(c) of the estimator model over the starts of sync_model.decide
MODEL_RULE = "resid_all"
RULES["fit2"] = None  # the better LS fit of lead/16 -2 and trail/16 +1, 30 dB cells only
RULES["oracle"] = None  # the best LS fit of every start, 30 dB cells only
RULES["resid"] = None  # least LS residual among the candidate starts of hold/16 1:1
RULES["resid_all"] = None  # least LS residual among the starts that hold l_g


# ONE BURST
def quantized_case(rng, tables, cell, antennas, tsc):
    profile, modulation, level, fading, main_range, _ = CELLS[cell]
    if modulation is None:
        modulation = stimulus.GMSK if rng.integers(2) == 0 else stimulus.PSK8
    timing = rng.uniform(*main_range) - main_path(profile)
    if level == 30:
        ebn0 = 30.0 - 10 * math.log10(3.0 if modulation == stimulus.PSK8 else 1.0)
        freq = 0.0
    else:
        ebn0 = level
        freq = rng.uniform(-1000.0, 1000.0)
    case = stimulus.make_case(rng, tables, modulation, tsc, profile, fading, ebn0, antennas,
                              angle=rng.uniform(-60, 60), timing=timing, freq_hz=freq, empty=cell == "empty")
    # 12-bit samples 12 dB below full scale, as the loader holds them
    x = case.window.samples
    scale = 2048 * 10 ** (-12 / 20) / math.sqrt(np.mean(np.abs(x) ** 2))
    q, _ = stimulus.quantize_iq(x, scale)
    case.window = replace(case.window, samples=q)
    return case, modulation


def with_start(sres, start, energy, tables, half_sample):
    """The sync result of another placement: its start, peak and timing."""
    span = 2 * tables.num_taps
    e = energy[0 if sres.modulation == stimulus.GMSK else 1, sres.tsc]
    peak = start + int(np.argmax(e[start : start + span]))
    timing, code = fixed.fit_timing(e, peak, half_sample)
    r0 = sres.mid_start - sres.start
    return replace(sres, start=start, starts=0, peak_lag=peak, timing=timing, timing_code=code, mid_start=r0 + start)


def run_burst(rng, tables, cfg, cell, index, rules):
    antennas = cfg.antennas
    tsc = index % P.NUM_TSC
    case, modulation = quantized_case(rng, tables, cell, antennas, tsc)
    samples = case.window.samples
    job = receiver.job_for_window(case.window)
    res = receiver.process(samples, job, tables, cfg)
    # Sync's own result, before the channel estimator's presence decision on the unit's placement
    sres = syncmod.synchronize(case.window, tables, cfg)
    ber_cell = CELLS[cell][2] == 30
    right = sres.modulation == modulation and sres.tsc == tsc
    energy = sres.lag_energy.astype(np.int64)
    e = energy[0 if sres.modulation == stimulus.GMSK else 1, sres.tsc]
    span = 2 * tables.num_taps
    floor = int(sres.floor)

    cache = {}

    def outcome(start):
        if start in cache:
            return cache[start]
        if start is None:
            ch = chanest.estimate(samples, sres, tables, cfg)
            s2 = receiver.placed(sres, ch)
        else:
            s2 = with_start(sres, start, energy, tables, case.window.half_sample)
            ch = chanest.estimate(samples, s2, tables, cfg)
        found, _, _ = chanest.presence(s2, ch, cfg)
        found = found and not sres.no_burst
        ok = found and right and abs(s2.timing - case.truth_timing) <= 0.5
        errors = -1
        if ber_cell and found and right:
            rec = replace(res.record, no_burst=False, ambiguous=s2.ambiguous)
            fin = receiver.finish(samples, job, rec, s2, ch, tables, cfg)
            errors = int(np.count_nonzero(fin.hard_bits != case.burst.bits))
        cache[start] = (errors, len(case.burst.bits), ch.snr_db, s2.start, s2.peak_lag, found, ok)
        return cache[start]

    out = {"candidates": -1 if sres.no_burst else sres.starts + 1}
    for name in rules:
        if name == "model":
            out[name] = outcome(None)
        elif name == "fit2":
            if not ber_cell:
                continue
            picks = [outcome(RULES[r](e, floor, span)) for r in ("trail/16 +1", "lead/16 -2")]
            out[name] = max(picks, key=lambda v: v[2])
        elif name in ("resid", "resid_all"):
            if name == "resid":
                lo, hi = hold_candidates(e, floor, span)
            else:
                g = int(np.argmax(e))
                lo, hi = max(g - span + 1, 0), min(g, len(e) - span)
            fits = [residual_energy(samples, sres, s, tables) for s in range(lo, hi + 1)]
            out[name] = outcome(lo + int(np.argmin(fits)))
        elif name == "oracle":
            if not ber_cell:
                continue
            best = max(range(model.NUM_LAGS - span + 1), key=lambda s: with_snr(samples, sres, s, energy, tables,
                                                                                    cfg, case.window.half_sample))
            out[name] = outcome(best)
        else:
            out[name] = outcome(RULES[name](e, floor, span))
    return out


def with_snr(samples, sres, start, energy, tables, cfg, half_sample):
    s2 = with_start(sres, start, energy, tables, half_sample)
    return chanest.estimate(samples, s2, tables, cfg).snr_db


# REPORT
def report(cell, antennas, rows, rules, seconds):
    ber_cell = CELLS[cell][2] == 30
    base = [r["present"] for r in rows]
    print(f"{cell} MON{antennas}: {len(rows)} bursts ({seconds:.0f} s)")
    for name in rules:
        vals = [r[name] for r in rows if name in r]
        if not vals:
            continue
        moved = sum(v[4] != b[4] for v, b in zip(vals, base))
        if ber_cell:
            good = [v for v in vals if v[0] >= 0]
            bits = sum(v[1] for v in good)
            errs = sum(v[0] for v in good)
            snr = np.array([v[2] for v in good])
            print(f"  {name:18s} BER {errs / max(bits, 1):7.4f}  bursts with errors {sum(v[0] > 0 for v in good):3d}"
                  f"  lost {len(vals) - len(good):2d}  SNR min {snr.min():5.1f} median {np.median(snr):5.1f}"
                  f"  peak moved {moved}")
        else:
            ok = sum(v[6] for v in vals)
            found = sum(v[5] for v in vals)
            print(f"  {name:18s} right {100.0 * ok / len(vals):6.2f}%  found {100.0 * found / len(vals):6.2f}%"
                  f"  peak moved {moved}")
    if "model" in rules and MODEL_RULE in rules:
        differ = sum(r["model"][:4] != r[MODEL_RULE][:4] for r in rows)
        print(f"  model and {MODEL_RULE} differ on {differ} bursts")

    # Candidates C and search passes per job that sync passed
    counts = np.bincount([r["candidates"] for r in rows if r["candidates"] > 0], minlength=15)
    passes = np.bincount([c // 2 + 1 if c > 1 else 0 for r in rows for c in [r["candidates"]] if c > 0],
                         minlength=8)
    print("  C      " + " ".join(f"{c}:{n}" for c, n in enumerate(counts) if n))
    print("  passes " + " ".join(f"{k}:{n}" for k, n in enumerate(passes) if n))
    sys.stdout.flush()


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--antennas", default="1,4")
    ap.add_argument("--count", type=int, default=200)
    ap.add_argument("--seed", type=int, default=11)
    ap.add_argument("--cells", default=",".join(CELLS))
    ap.add_argument("--rules", default=",".join(RULES))
    args = ap.parse_args()
    rules = args.rules.split(",")
    if "present" not in rules:
        rules.insert(0, "present")
    tables = Tables(num_taps=7)
    for antennas in (int(a) for a in args.antennas.split(",")):
        cfg = P.ReceiverConfig(antennas=antennas, combiner="rls" if antennas > 1 else "select", integer_back_end=True)
        for cell in args.cells.split(","):
            rng = np.random.default_rng([args.seed, antennas, list(CELLS).index(cell)])
            t0 = time.time()
            rows = [run_burst(rng, tables, cfg, cell, i, rules) for i in range(int(args.count * CELLS[cell][5]))]
            report(cell, antennas, rows, rules, time.time() - t0)


if __name__ == "__main__":
    main()
