#!/usr/bin/env python3
"""8PSK errors of the make ber-top scene in the double-precision model, by profile and outcome,
and the receiver taken apart step by step on the same windows.

usage: floor.py run OUTDIR [--seed S] [--frames F] [--carriers C] [--ebn0 DB...] [--jobs N]
                           [--profiles NAME,...] [--steps NAME,...] [--mlse-bursts N]
       floor.py detect [--profile NAME] [--modulation gmsk|8psk] [--bursts N] [--seed S] [--ebn0 DB...]
"""

import argparse
import math
import os
import pickle
import sys
from dataclasses import replace
from multiprocessing import Pool

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "top"))

import gen_ber_top as B  # noqa: E402
import top_model as M  # noqa: E402
from pyrmodel import chanest, channelizer, combiner, demap, equalizer, receiver, stimulus, sync, toplevel  # noqa: E402
from pyrmodel import params as P  # noqa: E402
from pyrmodel.stimulus import GMSK, POINTS, PSK8  # noqa: E402
from pyrmodel.tables import Tables, ls_matrix  # noqa: E402

PROFILES = B.PROFILES

# GMSK Eb/N0 below 8PSK in the traced scene, the spacing of the operating points (6.8 and 10.5 dB)
# when the floor was found. It sets the level step between a carrier's GMSK and 8PSK slots.
GMSK_BELOW_DB = 3.7
OUTCOMES = ("no burst", "wrong modulation", "wrong TSC", "timing off", "detected")
STEP_TAPS = {7: ("sync", "taps", "mrc7", "mlse"), 9: ("ls9",), 11: ("ls11", "taps11", "mrc")}
TRAINING_START = Tables().training_start
SEARCH = 24  # window samples either side of the true timing searched for the best tap window

STEPS = (
    ("model", "model receiver (record signs)"),
    ("sync", "true timing, modulation and TSC, LS estimate of 7 taps"),
    ("taps", "true 7 taps per stream and their residual covariance"),
    ("ls9", "true timing, LS estimate of 9 taps per stream"),
    ("ls11", "true timing, LS estimate of 11 taps per stream"),
    ("taps11", "true 11 taps per stream"),
    ("mrc", "true 11 taps, maximum-ratio combining in place of the combiner"),
    ("mrc7", "true 7 taps, maximum-ratio combining in place of the combiner"),
    ("mlse", "true 7 taps, full-state MLSE (262,144 states) in place of the DDFSE"),
    ("bypass", "front end bypassed: burst-level windows of the same profile, angle and timing"),
    ("bypass_sync", "front end bypassed, true timing, modulation and TSC"),
)


# SCENE
def scene(seed, frames, carriers, ebn0):
    """The ber-top scene with the offset in the NCO and the loop held, GMSK a fixed step below 8PSK."""
    return B.ber_case(seed, frames, carriers, {GMSK: ebn0 - GMSK_BELOW_DB, PSK8: ebn0}, preset=True, hold=True)


def clean_streams(case):
    """The same bursts with no noise. The noise is drawn after every burst, so the bursts match."""
    rng = np.random.default_rng(case.seed)
    plans = [s.plan if s else None for s in case.carriers]
    fed = M.samples_for(case.segments[0].frames)
    x, _ = stimulus.wideband_streams(plans, fed + M.TAIL_SAMPLES, rng, 4, toplevel.frontend_latency(M.RESAMPLER_START),
                                     None, tables=Tables())
    i_words, q_words, _ = stimulus.to_input_words(x)
    return i_words + 1j * q_words


def model_windows(words, case, truths, fed):
    """8PSK windows of the double-precision model with their records and truths."""
    result = B.double_model(words, case)
    truth_of = {(t.carrier, t.frame, t.slot): t for t in truths}
    out = {}
    for job in result.jobs:
        truth = truth_of.get((job.carrier, job.slot.frame, job.slot.slot))
        if job.desc.close_sample >= fed or truth is None or truth.plan.empty or truth.plan.modulation != PSK8:
            continue
        out[(job.carrier, job.slot.frame, job.slot.slot)] = dict(samples=job.samples, desc=job.desc,
                                                                 record=job.result.record, truth=truth)
    return out


def cached(path, make):
    if os.path.exists(path):
        with open(path, "rb") as f:
            return pickle.load(f)
    value = make()
    with open(path, "wb") as f:
        pickle.dump(value, f)
    return value


# OUTCOMES
def true_timing(truth):
    em = truth.emitters[0]
    return 2.0 * (em.timing + stimulus.strongest_delay(em.paths, 4))


def outcome(record, truth):
    if record.no_burst:
        return "no burst"
    if record.modulation != truth.burst.modulation:
        return "wrong modulation"
    if record.tsc != truth.burst.tsc:
        return "wrong TSC"
    if abs(record.timing / P.TIME_FRAC - true_timing(truth)) > 0.5:
        return "timing off"
    return "detected"


# TRUE CHANNEL
def stream_rows(samples, mid_start, taps, symbols):
    """Samples of burst symbols per stream (2a + p) for the tap placement at mid_start."""
    first = TRAINING_START + taps - 1
    idx = mid_start + np.arange(2)[:, None] + 2 * (np.asarray(symbols)[None, :] - first)
    ok = (idx >= 0) & (idx < samples.shape[1])
    rows = samples[:, np.clip(idx, 0, samples.shape[1] - 1)] * ok[None]
    return rows.reshape(-1, len(symbols))


def symbol_matrix(points, taps, symbols):
    sym = POINTS[points]
    return np.array([[sym[n - k] for k in range(taps)] for n in symbols])


def true_channel(clean, noisy, nominal, truth, taps, measured):
    """Taps that leave the least of the noise-free burst outside, fitted over the whole burst on
    the slot's own samples, with the residual covariance of the noisy window against them."""
    points = truth.burst.points
    symbols = np.arange(taps - 1, len(points))
    a = symbol_matrix(points, taps, symbols)
    pinv = np.linalg.pinv(a)
    z_clean = sync.derotate(clean * measured, PSK8)
    z_noisy = sync.derotate(noisy * measured, PSK8)
    centre = int(round(nominal + true_timing(truth) + 2 * TRAINING_START + taps - 1))
    best = None
    for mid_start in range(centre - SEARCH, centre + SEARCH + 1):
        y = stream_rows(z_clean, mid_start, taps, symbols)
        h = y @ pinv.T
        left = float(np.sum(np.abs(y - h @ a.T) ** 2))
        if best is None or left < best[0]:
            best = (left, mid_start, h)
    _, mid_start, h = best
    y = stream_rows(z_noisy, mid_start, taps, symbols)
    resid = y - h @ a.T
    cov = resid @ resid.conj().T / len(symbols)
    return mid_start, h, cov


def guard_mask(desc, length):
    mask = np.zeros(length)
    mask[max(desc.guard_open, 0) : max(desc.guard_close, 0)] = 1.0
    return mask


# MAXIMUM-RATIO COMBINING AND MLSE
def mrc(loaded, sres, h, cov, tables):
    """Weights of the largest output signal energy over noise for the true channel."""
    root = np.linalg.cholesky(cov + 1e-12 * np.trace(cov).real * np.eye(len(cov)))
    g = np.linalg.solve(root, h)
    u, _, _ = np.linalg.svd(g)
    w = np.linalg.solve(root.conj().T, u[:, 0])
    z = sync.derotate(loaded, sres.modulation)
    x = combiner.symbol_streams(z, sres.mid_start, tables, combiner.burst_symbols(tables))
    c = w.conj() @ h
    return combiner.CombResult(z=w.conj() @ x, c=c, sigma2=float(np.real(w.conj() @ cov @ w)), stream=0)


def mlse(y, b, known, modulation):
    """Viterbi over every state of the shortened channel's memory, for 8PSK."""
    assert modulation == PSK8
    memory = len(b) - 1
    states = 8**memory
    s = np.arange(states)
    digits = np.array([(s // 8**k) % 8 for k in range(memory)])  # digit k is a[n - k]
    partial = (b[:memory, None] * POINTS[digits]).sum(axis=0)
    oldest = b[memory] * POINTS  # a[n - memory]
    preds = (s // 8)[:, None] + 8 ** (memory - 1) * np.arange(8)[None, :]
    start = sum(int(known[k]) * 8**k for k in range(memory))
    pm = np.full(states, np.inf)
    pm[start] = 0.0
    back = np.zeros((len(y), states), dtype=np.int8)
    for n in range(len(y)):
        metric = np.abs(y[n] - partial[:, None] - oldest[None, :]) ** 2
        total = pm[preds] + metric
        j = np.argmin(total, axis=1)
        pm = total[s, j]
        pm -= pm.min()
        back[n] = j
    state = int(np.argmin(pm))
    path = np.zeros(len(y), dtype=int)
    for n in range(len(y) - 1, -1, -1):
        path[n] = state % 8
        state = int(preds[state, back[n, state]])
    return equalizer.HalfResult(decisions=path, metrics=np.zeros((len(y), 8)), errors=np.zeros(len(y)),
                                final_metrics=pm)


# LADDER
TABLES = {}


def tables_of(taps):
    if taps not in TABLES:
        TABLES[taps] = Tables(num_taps=taps)
    return TABLES[taps]


def hard_errors(res, truth):
    if res.hard_bits is None or len(res.hard_bits) != len(truth.burst.bits):
        return len(truth.burst.bits) // 2
    return int(np.count_nonzero(res.hard_bits != truth.burst.bits))


def genie_sync(sres_model, truth, mid_start):
    return replace(sres_model, no_burst=False, ambiguous=False, modulation=PSK8, tsc=int(truth.burst.tsc),
                   mid_start=int(mid_start), starts=0)


def run_back_end(samples, desc, sres, ch, tab, cfg, comb=None, equalize=equalizer.ddfse):
    rec = demap.Record(num_taps=tab.num_taps, evm=demap.NO_VALUE)
    return receiver.finish(samples, desc, rec, sres, ch, tab, cfg, comb=comb, equalize=equalize)


def with_taps(ch, h, cov):
    return replace(ch, h=h, covariance=cov, noise=np.real(np.diag(cov)).copy())


def ladder(item):
    """Errors of one 8PSK burst at every step asked for."""
    steps, burst, bypass_seed = item
    truth = burst["truth"]
    desc = burst["desc"]
    noisy = burst["samples"]
    clean = burst["clean"]
    cfg = P.ReceiverConfig(antennas=4)
    record = burst["record"]
    out = {"model": B.sign_errors(record.soft, truth.burst.bits)}
    mask = guard_mask(desc, noisy.shape[1])
    loaded = receiver.loaded_window(noisy, desc)
    window = stimulus.Window(noisy, desc.nominal, desc.half_sample)
    base = sync.synchronize(window, tables_of(7), cfg)
    for taps, group in STEP_TAPS.items():
        names = [n for n in group if n in steps]
        if not names:
            continue
        tab = tables_of(taps)
        mid_start, h, cov = true_channel(clean, noisy, desc.nominal, truth, taps, mask)
        sres = genie_sync(base, truth, mid_start)
        ch = chanest.estimate(noisy, sres, tab, cfg)
        true_ch = with_taps(ch, h, cov)
        for name in names:
            if name in ("sync", "ls9", "ls11"):
                res = run_back_end(noisy, desc, sres, ch, tab, cfg)
            elif name in ("taps", "taps11"):
                res = run_back_end(noisy, desc, sres, true_ch, tab, cfg)
            elif name in ("mrc", "mrc7"):
                res = run_back_end(noisy, desc, sres, true_ch, tab, cfg, comb=mrc(loaded, sres, h, cov, tab))
            else:
                res = run_back_end(noisy, desc, sres, true_ch, tab, cfg, equalize=mlse)
            out[name] = hard_errors(res, truth)

    if "bypass" in steps or "bypass_sync" in steps:
        plan = truth.plan
        rng = np.random.default_rng(bypass_seed)
        case = stimulus.make_case(rng, tables_of(7), PSK8, plan.tsc, plan.profile, "static", burst["ebn0"], 4,
                                  angle=plan.angle, timing=plan.timing, half_sample=desc.half_sample)
        job = receiver.job_for_window(case.window)
        res = receiver.process(case.window.samples, job, tables_of(7), cfg)
        out["bypass"] = hard_errors(res, case)
        if "bypass_sync" in steps:
            clean_case = stimulus.burst_window(case.emitters, 4, 0.0, None, half_sample=desc.half_sample)
            mid_start, _, _ = true_channel(clean_case.samples, case.window.samples, case.window.nominal,
                                           truth_like(case), 7, 1.0)
            base = sync.synchronize(case.window, tables_of(7), cfg)
            sres = genie_sync(base, truth_like(case), mid_start)
            ch = chanest.estimate(case.window.samples, sres, tables_of(7), cfg)
            out["bypass_sync"] = hard_errors(run_back_end(case.window.samples, job, sres, ch, tables_of(7), cfg), case)
    return out


def truth_like(case):
    """A burst-level case dressed as a stream truth for true_channel."""
    return stimulus.BurstTruth(0, 0, 0, None, case.burst, case.emitters, 0.0)


# REPORT
def run(args):
    os.makedirs(args.outdir, exist_ok=True)
    steps = args.steps.split(",")
    lines = []

    def log(text=""):
        print(text, flush=True)
        lines.append(text)

    base_case = scene(args.seed, args.frames, args.carriers, args.ebn0[0])
    clean_path = os.path.join(args.outdir, f"clean_{args.seed}_{args.frames}_{args.carriers}.pkl")

    def make_clean():
        words = clean_streams(base_case)
        fed = M.samples_for(base_case.segments[0].frames)
        _, truths, _ = B.streams(base_case)
        return model_windows(words, base_case, truths, fed)

    clean = cached(clean_path, make_clean)
    cases = {ebn0: scene(args.seed, args.frames, args.carriers, ebn0) for ebn0 in args.ebn0}
    paths = {ebn0: os.path.join(args.outdir, f"noisy_{args.seed}_{args.frames}_{args.carriers}_{ebn0:g}.pkl")
             for ebn0 in args.ebn0}
    missing = [ebn0 for ebn0 in args.ebn0 if not os.path.exists(paths[ebn0])]
    together = [ebn0 for ebn0 in missing if B.same_bursts(cases[ebn0], cases[missing[0]])]
    drawn = dict(zip(together, B.noise_levels([cases[ebn0] for ebn0 in together]))) if together else {}
    for ebn0 in args.ebn0:
        case = cases[ebn0]

        def make_noisy():
            words, truths, fed = drawn.pop(ebn0) if ebn0 in drawn else B.streams(case)
            return model_windows(words, case, truths, fed)

        windows = cached(paths[ebn0], make_noisy)
        bursts = []
        for key, w in sorted(windows.items()):
            if w["truth"].burst.modulation != PSK8 or key not in clean:
                continue
            c = clean[key]
            ratio = channelizer.gain_linear(w["desc"].gain) / channelizer.gain_linear(c["desc"].gain)
            bursts.append(dict(w, key=key, clean=c["samples"] * ratio, ebn0=ebn0))

        # Outcomes by profile
        log(f"8PSK Eb/N0 {ebn0:g} dB (GMSK {ebn0 - GMSK_BELOW_DB:g} dB), seed {args.seed}, {args.frames:g} frames, "
            f"{args.carriers} carriers, offset in the NCO, loop held: {len(bursts)} bursts")
        log(f"  {'profile':10s} {'bursts':>6s} {'BER':>9s}  " + "  ".join(f"{o:>18s}" for o in OUTCOMES))
        table = {}
        for b in bursts:
            kind = outcome(b["record"], b["truth"])
            errors = B.sign_errors(b["record"].soft, b["truth"].burst.bits)
            cell = table.setdefault(b["truth"].plan.profile, {o: [0, 0] for o in OUTCOMES})
            cell[kind][0] += 1
            cell[kind][1] += errors
        total = {o: [0, 0] for o in OUTCOMES}
        for profile in PROFILES + ("all",):
            cell = total if profile == "all" else table.get(profile, {o: [0, 0] for o in OUTCOMES})
            count = sum(v[0] for v in cell.values())
            errors = sum(v[1] for v in cell.values())
            bits = count * 3 * 116
            log(f"  {profile:10s} {count:6d} {errors / max(bits, 1):9.2e}  " +
                "  ".join(f"{v[0]:5d} bursts {v[1] / max(bits, 1):7.1e}" for v in (cell[o] for o in OUTCOMES)))
            if profile != "all":
                for o in OUTCOMES:
                    total[o][0] += cell[o][0]
                    total[o][1] += cell[o][1]

        # Ladder by profile
        chosen = [b for b in bursts if b["truth"].plan.profile in args.profiles.split(",")]
        work = []
        seen = {}
        for n, b in enumerate(chosen):
            profile = b["truth"].plan.profile
            seen[profile] = seen.get(profile, 0) + 1
            names = [s for s in steps if s != "mlse" or seen[profile] <= args.mlse_bursts]
            work.append((names, b, [args.seed, int(round(10 * ebn0)), n]))
        with Pool(args.jobs) as pool:
            results = pool.map(ladder, work, chunksize=4)
        log(f"  ladder, BER per profile ({len(chosen)} bursts)")
        for name, text in STEPS:
            if name not in steps:
                continue
            cells = []
            for profile in args.profiles.split(","):
                rows = [r for r, b in zip(results, chosen) if b["truth"].plan.profile == profile and name in r]
                bits = len(rows) * 348
                cells.append(f"{profile} {sum(r[name] for r in rows) / max(bits, 1):8.2e} ({len(rows):3d})")
            log(f"    {name:11s} " + "  ".join(cells) + f"  {text}")
        log("")
    with open(os.path.join(args.outdir, "floor.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    return 0


# BURST-LEVEL DETECTION
def detect(args):
    """Sync alone on burst-level windows of one profile: the bursts it takes wrongly, by TSC."""
    cfg = P.ReceiverConfig(antennas=4)
    for ebn0 in args.ebn0:
        rng = np.random.default_rng(args.seed)
        wrong = {}
        for n in range(args.bursts):
            tsc = n % P.NUM_TSC
            case = stimulus.make_case(rng, tables_of(7), args.modulation, tsc, args.profile, "static", ebn0, 4,
                                      angle=float(rng.uniform(-50.0, 50.0)), timing=float(rng.uniform(-2.0, 2.0)),
                                      half_sample=int(rng.integers(2)))
            sres = sync.synchronize(case.window, tables_of(7), cfg)
            if sres.modulation != args.modulation or sres.tsc != tsc:
                key = f"{args.modulation} TSC {tsc} as {sres.modulation} TSC {sres.tsc}"
                wrong[key] = wrong.get(key, 0) + 1
        listed = ", ".join(f"{key}: {count}" for key, count in sorted(wrong.items()))
        print(f"{args.profile} {args.modulation} Eb/N0 {ebn0:g} dB: {sum(wrong.values())} of {args.bursts} wrong"
              + (f" ({listed})" if listed else ""), flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    r = sub.add_parser("run")
    r.add_argument("outdir")
    r.add_argument("--seed", type=int, default=9101)
    r.add_argument("--frames", type=float, default=6)
    r.add_argument("--carriers", type=int, default=32)
    r.add_argument("--ebn0", type=float, nargs="+", default=[12.0, 14.0, 20.0])
    r.add_argument("--jobs", type=int, default=2)
    r.add_argument("--profiles", default=",".join(PROFILES))
    r.add_argument("--steps", default=",".join(s for s, _ in STEPS))
    r.add_argument("--mlse-bursts", type=int, default=10, help="bursts per profile given the full-state MLSE")
    d = sub.add_parser("detect")
    d.add_argument("--profile", default="weak_lead")
    d.add_argument("--modulation", default=PSK8)
    d.add_argument("--bursts", type=int, default=400)
    d.add_argument("--seed", type=int, default=5)
    d.add_argument("--ebn0", type=float, nargs="+", default=[3.0, 6.0, 12.0, 20.0, 40.0])
    args = parser.parse_args()
    return run(args) if args.command == "run" else detect(args)


if __name__ == "__main__":
    sys.exit(main())
