#!/usr/bin/env python3
"""Ambiguity rules compared on the bit-exact model: false flags on the detection target and
flags on same-midamble co-channel pairs, after the channel estimator's presence decision.

usage: ambiguity_study.py [--antennas 1,4] [--count N] [--seed N] [--random-sets N] [--project-only] [--pairs N]
"""

import argparse
import sys

import numpy as np

import sync_gen as gen
import sync_model as model
import sync_signal as sig

RATIO = gen.RESET_RATIOS[1]
SCENES = (
    # name, profile, Eb/N0, share of the count
    ("target", "single", gen.RATE_EBN0, 1.0),
    ("single 10 dB", "single", 10.0, 0.25),
    ("single 30 dB", "single", 30.0, 0.25),
    ("two_path", "two_path", gen.RATE_EBN0, 0.1),
    ("urban6", "urban6", gen.RATE_EBN0, 0.1),
    ("weak_lead", "weak_lead", gen.RATE_EBN0, 0.1),
    ("late5", "late5", gen.RATE_EBN0, 0.1),
    ("co-channel", "cochannel", gen.COCHANNEL_EBN0, 0.4),
)
MULTIPATH = (3, 4, 5, 6)


def uniform_set(seed):
    """Eight sequences of uniformly random symbols, none equal or opposite to another."""
    rng = np.random.default_rng(seed)
    mids = []
    while len(mids) < model.NUM_TSC:
        m = 1 - 2 * rng.integers(0, 2, model.REF_LEN)
        if all(abs(int(np.dot(m, c))) < model.REF_LEN for c in mids):
            mids.append(m)
    return np.array(mids)


def collect(antennas, mids, count, seed):
    """Chosen pass energies and decision inputs of every scene's jobs."""
    setup = gen.Setup(antennas, seed)
    setup.mids = [mids, mids]
    setup.words = [[sig.midamble_word(m) for m in mids]] * 2
    tables = setup.tables()
    taps = model.window_len(setup.num_taps[0]) // 2
    rows = {k: [] for k in ("scene", "mod", "energy", "region", "peak", "best", "no_burst", "noise")}
    for index, (_, profile, ebn0, share) in enumerate(SCENES):
        n = int(count * share)
        if profile == "cochannel":
            gen.cochannel_cases(setup, n, 0)
        else:
            for _ in range(n):
                setup.cases.append(gen.random_burst_case(setup, 0, ebn0, profile))
        for case in setup.cases:
            job = model.Job(case.nominal, case.half, case.bank, case.window_i, case.window_q)
            region, energy = model.energies(job, tables)
            r = model.decide(job, tables, setup.ratios[0], RATIO, antennas, lag_energy=energy, region_energy=region)
            noise = 0
            if not r["no_burst"]:
                noise = gen.est_model.residual_noise(case.window_i, case.window_q, r["mid_start"] - 2 * (taps - 1),
                                                     r["modulation"], taps, setup.words[0][r["tsc"]],
                                                     setup.pinv(0, r["tsc"]), antennas)
            for key, value in (("scene", index), ("mod", case.modulation), ("energy", energy[r["modulation"], r["tsc"]]),
                               ("region", region), ("peak", r["peak_lag"]), ("best", r["peak_energy"]),
                               ("no_burst", r["no_burst"]), ("noise", noise)):
                rows[key].append(value)
        setup.cases = []
    d = {k: np.array(v, dtype=np.int64) for k, v in rows.items()}
    d["found"] = np.array([not d["no_burst"][i] and gen.est_model.present(int(d["best"][i]), int(d["region"][i]),
                                                                          int(d["noise"][i]), setup.ratios[0],
                                                                          antennas, True)
                           for i in range(len(d["best"]))])
    d["peak_energy"] = d["energy"][np.arange(len(d["peak"])), d["peak"]]
    d["floor"] = (d["region"] * model.FLOOR_GAIN[antennas]) >> model.FLOOR_SHIFT
    d["far"] = np.abs(np.arange(model.NUM_LAGS)[None, :] - d["peak"][:, None]) >= model.FAR_LAGS
    return d


def window_max(x, k):
    c = np.concatenate([np.zeros((len(x), 1), dtype=np.int64), np.cumsum(x, axis=1)], axis=1)
    return (c[:, k:] - c[:, :-k]).max(axis=1)


# RULES
# Each returns the flag of every job at the reset ratio.
def far_sum(d, share_64, shift, window=0):
    """Far excess over the noise floor and share/64 of the peak lag, summed or windowed,
    against ratio / 2^shift of the best excess window."""
    far_floor = d["floor"] + (d["peak_energy"] * share_64) // 64
    x = np.maximum(d["energy"] - far_floor[:, None], 0) * d["far"]
    a = x.sum(axis=1) if window == 0 else window_max(x, window)
    return (a << shift) >= RATIO * d["best"]


def far_lag(d, ratio):
    """Strongest far lag against ratio/256 of the peak lag."""
    return 256 * (d["energy"] * d["far"]).max(axis=1) >= ratio * d["peak_energy"]


RULES = (
    ("old rule, floor T, ratio/256", lambda d: far_sum(d, 0, 8)),
    ("old rule, ratio/512", lambda d: far_sum(d, 0, 9)),
    ("floor T, 5 far lags", lambda d: far_sum(d, 0, 8, 5)),
    ("strongest far lag, 1/2 of peak", lambda d: far_lag(d, 128)),
    ("floor T + E*/8, ratio/512", lambda d: far_sum(d, 8, 9)),
    ("floor T + 5E*/32, ratio/512", lambda d: far_sum(d, 10, 9)),
    ("floor T + 3E*/16, ratio/512 (chosen)", lambda d: far_sum(d, 12, 9)),
    ("floor T + 3E*/16, 5 lags, ratio/512", lambda d: far_sum(d, 12, 9, 5)),
    ("floor T + E*/4, ratio/512", lambda d: far_sum(d, 16, 9)),
)


def report(name, d, flag):
    final = flag & d["found"]
    scene = d["scene"]
    target = scene == 0

    def pct(mask):
        return 100.0 * final[mask].mean()

    multipath = max(pct(scene == s) for s in MULTIPATH)
    print(f"  {name:40s} target {pct(target):5.2f} % (GMSK {pct(target & (d['mod'] == 0)):5.2f}) "
          f"10 dB {pct(scene == 1):4.2f} 30 dB {pct(scene == 2):4.2f} multipath {multipath:4.2f} "
          f"co-channel {pct(scene == 7):5.1f} %")


def pair_table(antennas, mids, count, seed, delays=(3, 5, 7, 8, 10, 12, 14, 16), powers=(0, -3, -6, -10)):
    """Pairs flagged ambiguous against the delay and relative power of a second burst with the
    same midamble, the first at Eb/N0 10 dB, after the presence decision."""
    setup = gen.Setup(antennas, seed)
    setup.mids = [mids, mids]
    setup.words = [[sig.midamble_word(m) for m in mids]] * 2
    tables = setup.tables()
    taps = model.window_len(setup.num_taps[0]) // 2
    rng = setup.rng
    print(f"{antennas} antennas, pairs flagged ambiguous, per cent of {count}")
    print("  delay " + " ".join(f"{p:6d} dB" for p in powers))
    for delay in delays:
        row = []
        for power in powers:
            flagged = 0
            for _ in range(count):
                case = gen.Case(0)
                case.modulation = int(rng.integers(2))
                case.tsc = int(rng.integers(8))
                case.nominal = 2 * sig.WIN_PRE
                case.half = int(rng.integers(2))
                case.offset_hz = rng.uniform(-gen.MAX_OFFSET_HZ, gen.MAX_OFFSET_HZ)
                first = rng.uniform(-16.0, 16.0 - 2 * delay)
                gen.burst_window(setup, case, [(case.modulation, case.tsc, "single", first, 0.0),
                                               (case.modulation, case.tsc, "single", first + 2 * delay, power)],
                                 gen.COCHANNEL_EBN0)
                job = model.Job(case.nominal, case.half, 0, case.window_i, case.window_q)
                r = model.decide(job, tables, setup.ratios[0], RATIO, antennas)
                if r["ambiguous"]:
                    noise = gen.est_model.residual_noise(case.window_i, case.window_q, r["mid_start"] - 2 * (taps - 1),
                                                         r["modulation"], taps, setup.words[0][r["tsc"]],
                                                         setup.pinv(0, r["tsc"]), antennas)
                    flagged += gen.est_model.present(r["peak_energy"], r["region_energy"], noise, setup.ratios[0],
                                                     antennas, True)
            row.append(100.0 * flagged / count)
        print(f"  {delay:5d} " + " ".join(f"{v:8.1f}%" for v in row))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--antennas", default="1,4")
    parser.add_argument("--count", type=int, default=4000, help="target bursts per set")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--random-sets", type=int, default=4)
    parser.add_argument("--pairs", type=int, default=0, help="pairs per cell of the co-channel table instead")
    parser.add_argument("--project-only", action="store_true", help="the project's midambles alone")
    args = parser.parse_args()

    if args.pairs:
        for antennas in (int(a) for a in args.antennas.split(",")):
            pair_table(antennas, sig.search_midambles(gen.MIDAMBLE_SEEDS[0]), args.pairs, args.seed)
        return 0

    sets = [("project", sig.project_midambles()), ("unit testbench", sig.search_midambles(gen.MIDAMBLE_SEEDS[0]))]
    sets += [(f"uniform random {k + 1}", uniform_set(k + 1)) for k in range(args.random_sets)]
    if args.project_only:
        sets = sets[:1]
    for antennas in (int(a) for a in args.antennas.split(",")):
        for name, mids in sets:
            side = max(sig.far_response(m) for m in mids)
            print(f"{antennas} antennas, {name} midambles (far response {side:.3f})")
            d = collect(antennas, mids, args.count, args.seed)
            for rule, fn in RULES:
                report(rule, d, fn(d))
    return 0


if __name__ == "__main__":
    sys.exit(main())
