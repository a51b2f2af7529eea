#!/usr/bin/env python3
"""Loss ladder of the model's 8PSK BER on the flat channel against AWGN theory plus the array gain.

usage: ladder.py [--bursts N] [--jobs N] [--seed N] [--out FILE]
"""

import argparse
import math
import os
import sys
from multiprocessing import Pool

# One BLAS thread per worker, since the pool already fills the cores it is given.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from pyrmodel import chanest, channelizer, combiner, demap, equalizer, measure, prefilter, pulse, receiver, stimulus, sync  # noqa: E402
from pyrmodel import params as P  # noqa: E402
from pyrmodel.stimulus import POINTS, PSK8, ROTATION  # noqa: E402
from pyrmodel.tables import Tables  # noqa: E402

TARGET = 1e-2
ANTENNAS = 4
ARRAY_GAIN_DB = 10.0 * math.log10(ANTENNAS)
THETA = ROTATION[PSK8]
GRID_DB = 0.5
BOOTSTRAP = 300
ISI_FLOOR = 2e-3  # autocorrelation taps below this fraction of g0 are left out of the ideal trellis

STEPS = (
    ("mfb", "matched-filter bound, genie ISI removal, known channel"),
    ("mlse", "full-state MLSE on the pulse, known channel"),
    ("ddfse_known", "prefilter and DDFSE, known channel (one T/2 phase after MRC)"),
    ("ddfse_est", "prefilter and DDFSE, LS channel estimate"),
    ("trained", "RLS combiner trained on the midamble, four antennas"),
    ("dd", "decision-directed combiner (model receiver)"),
    ("soft", "soft-bit signs of the model receiver"),
)

# Each stage runs on the same windows and yields the error counts of one or more steps.
STAGES = (
    ("white", ("mfb_white",), 1.0),
    ("ideal", ("mfb", "mlse"), 1.5),
    ("single", ("ddfse_known", "ddfse_est"), 2.5),
    ("trained", ("trained",), 4.5),
    ("receiver", ("dd", "soft"), 5.0),
)

_TABLES = None


def tables():
    global _TABLES
    if _TABLES is None:
        _TABLES = Tables()
    return _TABLES


# WINDOWS
def flat_case(seed, ebn0, index, noise="bank"):
    """The flat scene of the back-end BER bench, in double precision."""
    rng = np.random.default_rng([seed, int(round(100 * ebn0)) + 100000, index])
    tab = tables()
    tsc = int(rng.integers(P.NUM_TSC))
    return stimulus.make_case(rng, tab, PSK8, tsc, "single", "static", ebn0, ANTENNAS,
                              angle=float(rng.uniform(-50.0, 50.0)), timing=float(rng.uniform(-2.0, 2.0)),
                              half_sample=int(rng.integers(2)), noise=noise)


def spatial_mrc(case):
    """Known-channel maximum ratio combining of the antennas to one stream of unit signal gain."""
    em = case.emitters[0]
    path = em.paths[0]
    s = em.amplitude() * np.exp(1j * em.phase) * path.gain * stimulus.steering(path.angle, ANTENNAS)
    return (np.conj(s) @ case.window.samples) / np.real(np.vdot(s, s))


def window_times(window):
    k = np.arange(window.samples.shape[-1])
    return (k - window.nominal) / 2.0 - 0.25 * window.half_sample


def data_errors(points, case, tab):
    bits = np.concatenate([demap.point_bits(points[n], tab, PSK8) for n in tab.data_indices()]).astype(int)
    return int(np.count_nonzero(bits != case.burst.bits))


def slice_8psk(value):
    return np.round(np.angle(value) / (np.pi / 4)).astype(int) % 8


# IDEAL DETECTORS
def matched_filter(case, y):
    """Symbol-rate matched filter outputs and their Gram matrix on the window's own sample grid."""
    tab = tables()
    t = window_times(case.window)
    n = np.arange(tab.burst_length)
    pulses = pulse.c0(t[None, :] - case.emitters[0].timing - n[:, None])
    return pulses @ y, pulses @ pulses.T


def mfb_points(case, y):
    mf, gram = matched_filter(case, y)
    b = case.burst.rotated()
    isi = gram @ b - np.diag(gram) * b
    n = np.arange(len(b))
    return slice_8psk((mf - isi) * np.exp(-1j * THETA * n)), mf, gram


def trellis_memory(gram):
    mid = gram.shape[0] // 2
    g = np.abs(gram[mid, mid - 8 : mid + 1][::-1])
    return max(k for k in range(1, len(g)) if g[k] >= ISI_FLOOR * g[0])


class Trellis:
    """Index tables of a full-state trellis over 8PSK with memory M."""

    def __init__(self, memory):
        self.memory = memory
        self.states = 8**memory
        s = np.arange(self.states)
        self.digits = np.array([(s // 8**k) % 8 for k in range(memory)])  # digit k is a[n-1-k]
        low = self.states // 8
        self.pred = (s // 8)[:, None] + low * np.arange(8)[None, :]  # predecessors of each new state
        self.input = s % 8


def mlse_points(case, mf, gram, trellis):
    """Ungerboeck MLSE over the whole burst with known tails and midamble."""
    tab = tables()
    n_burst = tab.burst_length
    mid = n_burst // 2
    M = trellis.memory
    g = gram[mid, mid - np.arange(1, M + 1)] * np.exp(-1j * THETA * np.arange(1, M + 1))
    isi = (g[:, None] * POINTS[trellis.digits]).sum(axis=0)  # per state
    cross = np.real(np.conj(POINTS)[None, :] * isi[:, None])  # state x input
    y = mf * np.exp(-1j * THETA * np.arange(n_burst))

    known = np.full(n_burst, -1)
    layout_known = np.ones(n_burst, dtype=bool)
    layout_known[tab.data_indices()] = False
    known[layout_known] = case.burst.points[layout_known]

    start = sum(int(case.burst.points[M - 1 - k]) * 8**k for k in range(M))
    pm = np.full(trellis.states, -np.inf)
    pm[start] = 0.0
    back = np.zeros((n_burst, trellis.states), dtype=np.int8)
    pred_input = trellis.input[:, None]
    for n in range(M, n_burst):
        gain = 2.0 * np.real(np.conj(POINTS) * y[n]) - 2.0 * cross  # state x input
        cand = pm[trellis.pred] + gain[trellis.pred, pred_input]
        j = np.argmax(cand, axis=1)
        pm = cand[np.arange(trellis.states), j]
        if known[n] >= 0:
            pm[trellis.input != known[n]] = -np.inf
        back[n] = j
    state = int(np.argmax(pm))
    points = case.burst.points.copy()
    for n in range(n_burst - 1, M - 1, -1):
        points[n] = state % 8
        state = int(trellis.pred[state, back[n, state]])
    return points


# MODEL BACK END
def back_end(z, c, sigma2, sres, tab, cfg):
    """Prefilter, equalizer and demapper of the model, as the receiver runs them."""
    L = tab.num_taps
    t0 = tab.training_start
    n_burst = tab.burst_length
    pre_r = prefilter.design(c, sigma2)
    pre_l = prefilter.design(prefilter.reverse_channel(c), sigma2)
    y_right = prefilter.filter_right(z, pre_r.f, np.arange(t0, n_burst))
    left_syms = np.arange(t0 - 1, -1, -1)
    y_left = prefilter.filter_left(z, pre_l.f, left_syms, L)
    train = combiner.training_points(tab, sres.tsc)
    eq_r = equalizer.ddfse(y_right[P.MIDAMBLE_LEN :], pre_r.b, [int(train[P.MIDAMBLE_LEN - 1 - k]) for k in range(L)], PSK8)
    eq_l = equalizer.ddfse(y_left, pre_l.b, [int(train[k]) for k in range(L)], PSK8)
    points = np.full(n_burst, -1, dtype=int)
    points[t0 : t0 + P.MIDAMBLE_LEN] = train
    points[t0 + P.MIDAMBLE_LEN :] = eq_r.decisions
    points[left_syms] = eq_l.decisions
    metrics = np.zeros((n_burst, 8))
    metrics[t0 + P.MIDAMBLE_LEN :] = eq_r.metrics
    metrics[left_syms] = eq_l.metrics
    data = tab.data_indices()
    _, _, codes = demap.soft_values(metrics[data], tab, PSK8, 0.5 * (pre_r.sigma2 + pre_l.sigma2), cfg.glob.soft_scale,
                                    points[data])
    return points, codes


def true_stream_channel(case, mid_start, taps):
    """Derotated response of the MRC stream per T/2 phase, in the LS placement at mid_start."""
    em = case.emitters[0]
    unit = stimulus.Emitter(em.burst, [stimulus.Path(0.0, 1.0 + 0j, 0.0)], 0.0, em.timing, 0.0, 0.0)
    return measure.stream_channel(unit, case.window.nominal, case.window.half_sample, mid_start, tables(), PSK8, 1, taps)


# STAGES
def run_stage(args):
    stage, seed, ebn0, first, count = args
    tab = tables()
    L = tab.num_taps
    cfg1 = P.ReceiverConfig(antennas=1)
    cfg4 = P.ReceiverConfig(antennas=ANTENNAS)
    cfg_train = P.ReceiverConfig(antennas=ANTENNAS)
    cfg_train.comb_decision_directed = False
    rx_noise = float(np.sum(stimulus.receive_filter() ** 2))
    trellis = None
    rows = []
    for index in range(first, first + count):
        case = flat_case(seed, ebn0, index, "white" if stage == "white" else "bank")
        half = len(case.burst.bits) // 2
        if stage == "white":
            points, _, _ = mfb_points(case, spatial_mrc(case))
            full = case.burst.points.copy()
            full[tab.data_indices()] = points[tab.data_indices()]
            rows.append((data_errors(full, case, tab),))
            continue
        if stage == "ideal":
            y = spatial_mrc(case)
            points, mf, gram = mfb_points(case, y)
            full = case.burst.points.copy()
            full[tab.data_indices()] = points[tab.data_indices()]
            if trellis is None:
                trellis = Trellis(trellis_memory(gram))
            rows.append((data_errors(full, case, tab), data_errors(mlse_points(case, mf, gram, trellis), case, tab)))
            continue

        sres = sync.synchronize(case.window, tab, cfg4)
        if sres.no_burst or sres.tsc != case.burst.tsc or sres.modulation != PSK8:
            rows.append((half, half) if stage in ("single", "receiver") else (half,))
            continue
        if stage == "single":
            y = spatial_mrc(case)
            one = y[None, :]
            ch = chanest.estimate(one, sres, tab, cfg1)
            sres = receiver.placed(sres, ch)
            zs = combiner.symbol_streams(sync.derotate(one, PSK8), sres.mid_start, tab, combiner.burst_symbols(tab))
            wide = true_stream_channel(case, sres.mid_start, range(-8, L + 8))
            inside = wide[:, 8 : 8 + L]
            stream = int(np.argmax(np.sum(np.abs(inside) ** 2, axis=1)))
            outside = float(np.sum(np.abs(wide[stream]) ** 2) - np.sum(np.abs(inside[stream]) ** 2))
            sigma2 = case.noise_var * rx_noise / ANTENNAS + outside
            known, _ = back_end(zs[stream], inside[stream], sigma2, sres, tab, cfg1)
            sel = combiner.select(one, sres, ch, tab, cfg1)
            estimated, _ = back_end(sel.z, sel.c, sel.sigma2, sres, tab, cfg1)
            rows.append((data_errors(known, case, tab), data_errors(estimated, case, tab)))
        elif stage == "trained":
            ch = chanest.estimate(case.window.samples, sres, tab, cfg4)
            sres = receiver.placed(sres, ch)
            comb = combiner.combine(case.window.samples, sres, ch, tab, cfg_train)
            points, _ = back_end(comb.z, comb.c, comb.sigma2, sres, tab, cfg4)
            rows.append((data_errors(points, case, tab),))
        else:
            ch = chanest.estimate(case.window.samples, sres, tab, cfg4)
            sres = receiver.placed(sres, ch)
            comb = combiner.combine(case.window.samples, sres, ch, tab, cfg4)
            points, codes = back_end(comb.z, comb.c, comb.sigma2, sres, tab, cfg4)
            soft_bits = (np.asarray(codes) < 0).astype(int)
            rows.append((data_errors(points, case, tab), int(np.count_nonzero(soft_bits != case.burst.bits))))
    return rows, trellis.memory if trellis else None


# CROSSING AND ITS SPREAD
def crossing(ebn0, ber):
    """Eb/N0 at the target from a quadratic fit of log BER over the points around it."""
    x = np.asarray(ebn0, dtype=float)
    ber = np.asarray(ber, dtype=float)
    if np.any(ber <= 0.0):
        return None
    y = np.log10(ber)
    coef = np.polyfit(x, y, 2 if len(x) >= 4 else 1)
    roots = np.roots(np.polysub(coef, [math.log10(TARGET)]))
    real = [float(np.real(r)) for r in roots if abs(np.imag(r)) < 1e-9 and x[0] - 0.25 <= np.real(r) <= x[-1] + 0.25]
    return min(real, key=lambda r: abs(r - float(np.mean(x)))) if real else None


def fit_points(errors, bits):
    """The points that bracket the target, with one more on each side where there is one."""
    ber = [e.sum() / (len(e) * bits) for e in errors]
    above = [k for k, b in enumerate(ber) if b >= TARGET]
    below = [k for k, b in enumerate(ber) if b < TARGET]
    if not above or not below:
        return None
    lo = max(max(above) - 1, 0)
    hi = min(min(below) + 1, len(ber) - 1)
    return list(range(lo, hi + 1))


def measure_step(ebn0, errors, bits, rng):
    pick = fit_points(errors, bits)
    if pick is None:
        return None
    x = [ebn0[k] for k in pick]
    at = crossing(x, [errors[k].sum() / (len(errors[k]) * bits) for k in pick])
    spread = []
    for _ in range(BOOTSTRAP):
        ber = []
        for k in pick:
            e = errors[k][rng.integers(0, len(errors[k]), len(errors[k]))]
            ber.append(e.sum() / (len(e) * bits))
        value = crossing(x, ber)
        if value is not None:
            spread.append(value)
    std = float(np.std(spread)) if len(spread) > BOOTSTRAP // 2 else None
    return at, std, x, int(sum(errors[k].sum() for k in pick)), int(sum(len(errors[k]) for k in pick) * bits)


# CALIBRATION THROUGH THE FRONT END
def front_end_calibration(seed, ebn0=6.0, rule="stream", level_db=-30.0, bin_index=9):
    """Eb/N0 of one 8PSK carrier after the double-precision bank and the AGC's 12-bit rounding.

    With rule "stream" the input noise is set as the model's stream command sets it, and with
    "density" from N0 = Es / (Eb/N0 * bits) over the full input rate.
    """
    rng = np.random.default_rng(seed)
    tab = tables()
    frames = 6
    samples = int(round(frames * P.QSYM_PER_FRAME / 4.0 * P.SYMBOL_TIME * P.INPUT_RATE))
    slots = {s: stimulus.SlotPlan(PSK8, s % P.NUM_TSC, level_db) for s in range(P.SLOTS_PER_FRAME)}
    plan = [stimulus.CarrierPlan(bin_index, 0, 0.0, slots)]
    oversampling_db = 10.0 * math.log10(P.INPUT_RATE / float(P.SYMBOL_RATE))
    if rule == "stream":
        noise_dbfs = level_db - ebn0 - oversampling_db
    else:
        noise_dbfs = level_db - ebn0 - 10.0 * math.log10(stimulus.BITS_PER_SYMBOL[PSK8]) + oversampling_db
    signal, truths = stimulus.wideband_streams(plan, samples, rng, 1, 0.0, None, tables=tab)
    noise = stimulus.complex_noise(rng, signal.shape, 32768.0**2 * 10.0 ** (noise_dbfs / 10.0))
    bank = channelizer.FilterBank(channelizer.design_prototype(), 1)
    out_s = bank.run(signal)[:, 0, bin_index]
    out_n = channelizer.FilterBank(channelizer.design_prototype(), 1).run(noise)[:, 0, bin_index]

    # AGC at the code that brings the sum to its target, then the 12-bit rounding
    glob = P.GlobalConfig()
    code = glob.agc_fixed_gain
    for _ in range(200):
        q, clip = channelizer.apply_gain(out_s + out_n, code)
        code = channelizer.next_gain(code, channelizer.power_dbfs(q), int(np.count_nonzero(clip)), glob)
    q, _ = channelizer.apply_gain(out_s + out_n, code)
    gain = channelizer.gain_linear(code)
    out_n_agc = q - gain * out_s  # bank noise and rounding

    # Signal power over the burst interiors, noise density over the passband
    delay = channelizer.GROUP_DELAY / P.INPUT_RATE
    t = np.arange(len(out_s)) * P.FRAME_ADVANCE / P.INPUT_RATE - delay + (P.FRAME_ADVANCE - 1) / P.INPUT_RATE
    inside = np.zeros(len(t), dtype=bool)
    for tr in truths:
        for first, last in ((8, 58), (92, 142)):
            inside |= (t >= tr.start_time + first * P.SYMBOL_TIME) & (t < tr.start_time + last * P.SYMBOL_TIME)
    es = float(np.mean(np.abs(out_s[inside]) ** 2)) * P.SYMBOL_TIME

    def density(x, scale):
        seg = 256
        win = np.hanning(seg)
        rate = P.BANK_RATE
        f = np.fft.fftfreq(seg, 1.0 / rate)
        use = np.abs(f) < 80e3
        rows = [np.abs(np.fft.fft(win * x[k : k + seg])) ** 2 for k in range(0, len(x) - seg, seg // 2)]
        return float(np.mean(np.mean(rows, axis=0)[use])) / (rate * np.sum(win**2)) / scale

    n0_bank = density(out_n, 1.0)
    n0_agc = density(out_n_agc, gain**2)
    bits = stimulus.BITS_PER_SYMBOL[PSK8]
    bank_ebn0 = 10.0 * math.log10(es / n0_bank / bits)
    agc_ebn0 = 10.0 * math.log10(es / n0_agc / bits)
    return {"requested": ebn0, "bank": bank_ebn0, "agc": agc_ebn0, "code": code}


def burst_calibration(seed, ebn0=6.0, count=200):
    """Es per antenna of the burst-level windows and N0 of their noise in the passband."""
    es, n0 = [], []
    for index in range(count):
        case = flat_case(seed + 1, ebn0, index)
        em = case.emitters[0]
        # Data fields only, because the midamble's symbols are not independent.
        times = np.concatenate([np.arange(8.0, 58.0, 0.5), np.arange(92.0, 142.0, 0.5)])
        sig = stimulus.emitter_signal(em, times, ANTENNAS)
        es.append(float(np.mean(np.abs(sig) ** 2)))
        clean = stimulus.burst_window(case.emitters, ANTENNAS, 0.0, None, half_sample=case.window.half_sample)
        noise = case.window.samples - clean.samples
        spec = np.abs(np.fft.fft(noise * np.hanning(noise.shape[1]), axis=1)) ** 2
        f = np.fft.fftfreq(noise.shape[1], 1.0 / P.SPS)  # cycles per symbol
        use = np.abs(f) < 0.3
        n0.append(float(np.mean(spec[:, use])) / (P.SPS * np.sum(np.hanning(noise.shape[1]) ** 2)))
    esn0 = np.mean(es) / np.mean(n0)
    return 10.0 * math.log10(esn0 / stimulus.BITS_PER_SYMBOL[PSK8])


def theory_crossing():
    lo, hi = -5.0, 15.0
    for _ in range(60):
        mid = 0.5 * (lo + hi)
        if measure.ber_8psk_awgn(mid + ARRAY_GAIN_DB) > TARGET:
            lo = mid
        else:
            hi = mid
    return 0.5 * (lo + hi)


# SWEEP
def sweep(pool, stage, names, guess, bursts, jobs, seed, log):
    bits = len(stimulus.make_burst(np.random.default_rng(0), tables(), PSK8).bits)
    results = {}
    memory = None

    def evaluate(x):
        nonlocal memory
        if x in results:
            return
        share = -(-bursts // jobs)
        chunks = [(stage, seed, x, k * share, min(share, bursts - k * share)) for k in range(jobs) if k * share < bursts]
        rows = []
        for part, mem in pool.map(run_stage, chunks):
            rows += part
            memory = mem or memory
        results[x] = np.array(rows)
        log("  {:8s} {:5.2f} dB: ".format(stage, x) + ", ".join(
            "{} {:.2e}".format(n, results[x][:, i].sum() / (len(rows) * bits)) for i, n in enumerate(names)))

    def ber(x, i):
        return results[x][:, i].sum() / (len(results[x]) * bits)

    x0 = round(guess / GRID_DB) * GRID_DB
    for x in (x0 - GRID_DB, x0, x0 + GRID_DB):
        evaluate(x)
    for _ in range(12):
        grid = sorted(results)
        low, high = grid[0], grid[-1]
        need_low = any(ber(low, i) < TARGET or ber(grid[1], i) < TARGET for i in range(len(names)))
        need_high = any(ber(high, i) >= TARGET or ber(grid[-2], i) >= TARGET for i in range(len(names)))
        if not need_low and not need_high:
            break
        if need_low:
            evaluate(low - GRID_DB)
        if need_high:
            evaluate(high + GRID_DB)
    grid = sorted(results)
    return grid, {n: [results[x][:, i] for x in grid] for i, n in enumerate(names)}, bits, memory


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=2000, help="bursts per Eb/N0 point")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=9100)
    parser.add_argument("--stages", default=",".join(s[0] for s in STAGES))
    parser.add_argument("--out", default="-")
    args = parser.parse_args()
    lines = []

    def log(text=""):
        print(text, flush=True)
        lines.append(text)

    theory = theory_crossing()
    failed = []

    # CALIBRATION
    burst_ebn0 = burst_calibration(args.seed)
    log("calibration: burst windows at Eb/N0 6.00 dB measure {:.2f} dB per antenna".format(burst_ebn0))
    if abs(burst_ebn0 - 6.0) > 0.1:
        failed.append("burst windows are {:+.2f} dB off their Eb/N0".format(burst_ebn0 - 6.0))
    for rule in ("density", "stream"):
        front = front_end_calibration(args.seed, rule=rule)
        log("calibration: {} noise rule at Eb/N0 {:.2f} dB measures {:.2f} dB after the bank, {:.2f} dB after "
            "the AGC (gain code {})".format(rule, front["requested"], front["bank"], front["agc"], front["code"]))
        if rule == "density" and abs(front["agc"] - front["requested"]) > 0.15:
            failed.append("front end is {:+.2f} dB off its Eb/N0".format(front["agc"] - front["requested"]))

    # SWEEPS
    measured = {}
    wanted = args.stages.split(",")
    with Pool(args.jobs) as pool:
        for stage, names, guess in STAGES:
            if stage not in wanted:
                continue
            grid, errors, bits, memory = sweep(pool, stage, names, guess, args.bursts, args.jobs, args.seed, log)
            if memory:
                log("  ideal trellis memory {} ({} states)".format(memory, 8**memory))
            for name in names:
                rng = np.random.default_rng([args.seed, len(measured)])
                measured[name] = measure_step(grid, errors[name], bits, rng)
                if measured[name] is None or measured[name][0] is None or measured[name][1] is None:
                    failed.append("{}: BER does not cross {:.0e} on {}".format(name, TARGET, grid))
                    measured[name] = None

    # LADDER
    white = measured.get("mfb_white")
    if white:
        log("calibration: matched-filter bound with white noise reaches {:.0e} at {:.2f} ± {:.2f} dB, "
            "theory at {:.2f} dB".format(TARGET, white[0], 1.96 * white[1], theory))
        if abs(white[0] - theory) > 0.1:
            failed.append("matched-filter bound with white noise is {:+.2f} dB off theory".format(white[0] - theory))
    log("")
    log("8PSK flat channel, Eb/N0 per antenna at BER {:.0e}; theory with {:.2f} dB array gain {:.2f} dB".format(
        TARGET, ARRAY_GAIN_DB, theory))
    log("  step  Eb/N0     95% CI   share   over theory  bits at fit points  errors  description")
    before = theory
    for k, (name, text) in enumerate(STEPS, start=1):
        m = measured.get(name)
        if m is None:
            log("  {}     -".format(k))
            continue
        at, std, _, errors, bits = m
        log("  {}    {:5.2f}  ±{:5.2f}  {:+6.2f}  {:+7.2f}      {:9d}  {:8d}  {}".format(
            k, at, 1.96 * std, at - before, at - theory, bits, errors, text))
        before = at
    for text in failed:
        log("FAILED: " + text)
    if args.out != "-":
        os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
        with open(args.out, "w") as f:
            f.write("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
