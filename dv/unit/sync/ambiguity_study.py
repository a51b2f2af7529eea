#!/usr/bin/env python3
"""Ambiguity rules compared on the bit-exact model: false flags on the detection target and
flags on same-midamble co-channel pairs, after the channel estimator's presence decision.

usage: ambiguity_study.py [--antennas 1,4] [--count N] [--seed N] [--random-sets N] [--property-sets N]
                          [--project-only] [--jobs N] [--pairs N] [--unit-cases]
"""

import argparse
import multiprocessing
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
    keys = ("scene", "mod", "tsc", "energy", "region", "peak", "best", "no_burst", "ambiguous", "noise")
    rows = {k: [] for k in keys}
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
                noise = gen.est_model.placed_residual_noise(case.window_i, case.window_q, r["mid_start"], r["starts"],
                                                     r["modulation"], taps, setup.words[0][r["tsc"]],
                                                     setup.pinv(0, r["tsc"]), antennas)
            values = (index, case.modulation, r["tsc"], energy[r["modulation"], r["tsc"]], region, r["peak_lag"],
                      r["peak_energy"], r["no_burst"], r["ambiguous"], noise)
            for key, value in zip(keys, values):
                rows[key].append(value)
        setup.cases = []
    d = {k: np.array(v, dtype=np.int64) for k, v in rows.items()}
    d["found"] = np.array([not d["no_burst"][i] and gen.est_model.present(int(d["best"][i]), int(d["region"][i]),
                                                                          int(d["noise"][i]), setup.ratios[0],
                                                                          antennas, True)
                           for i in range(len(d["best"]))])
    d["peak_energy"] = d["energy"][np.arange(len(d["peak"])), d["peak"]]
    d["floor"] = (d["region"] * model.FLOOR_GAIN[antennas]) >> model.FLOOR_SHIFT
    d["distance"] = np.abs(np.arange(model.NUM_LAGS)[None, :] - d["peak"][:, None])
    d["far"] = d["distance"] >= model.FAR_LAGS
    words = setup.words[0]
    d["sidelobe"] = np.array([[max(abs(model.sidelobe(w, k // 2)), abs(model.sidelobe(w, (k + 1) // 2)))
                               for k in range(model.NUM_LAGS)] for w in words], dtype=np.int64)[d["tsc"][:, None],
                                                                                                 d["distance"]]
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


def sidelobe_excess(d, scale, shift, share_64):
    """Far excess over the noise floor, share/64 of the peak lag and E* u(d)^2 >> shift, with
    u(d) = 2 rho(d) + round(scale sqrt(d/2)) and rho(d) the larger sidelobe of the chosen
    midamble at the two symbol shifts next to d."""
    margin = np.floor(scale * np.sqrt(np.arange(model.NUM_LAGS) / 2.0) + 0.5).astype(np.int64)
    u = 2 * d["sidelobe"] + margin[d["distance"]]
    peak = d["peak_energy"][:, None]
    far_floor = d["floor"][:, None] + ((peak * share_64) >> 6) + ((peak * u * u) >> shift)
    return np.maximum(d["energy"] - far_floor, 0) * d["far"]


def sidelobe_scaled(d, scale, gain, base, shift):
    """Far excess over the noise floor and (gain E* (u(d)^2 + base)) >> shift."""
    margin = np.floor(scale * np.sqrt(np.arange(model.NUM_LAGS) / 2.0) + 0.5).astype(np.int64)
    u = 2 * d["sidelobe"] + margin[d["distance"]]
    far_floor = d["floor"][:, None] + ((d["peak_energy"][:, None] * gain * (u * u + base)) >> shift)
    return np.maximum(d["energy"] - far_floor, 0) * d["far"]


def gain_one(d, scale, base):
    """Summed far excess over the floor 3 E* (u(d)^2 + base) >> 13, about (rho + z sqrt(k))^2 / 683 of E*."""
    return pick(sidelobe_scaled(d, scale, 3, base, 13), d, "sum", 9)


def sidelobe_rule(d, scale, shift, share_64, how="sum", ratio_shift=9):
    return pick(sidelobe_excess(d, scale, shift, share_64), d, how, ratio_shift)


def by_lags(d, how, ratio_shift):
    """The chosen far floor with the sum, the strongest far lag or the strongest two adjacent."""
    return pick(sidelobe_scaled(d, 1, 3, 128, 13), d, how, ratio_shift)


def pick(x, d, how, ratio_shift):
    if how == "max":
        a = x.max(axis=1)
    elif how == "pair":
        a = (x[:, 1:] + x[:, :-1]).max(axis=1)
    else:
        a = x.sum(axis=1)
    return (a << ratio_shift) >= RATIO * d["best"]


CHOSEN = "sidelobe x1, z 1/2, 3E*/64 (chosen)"
RULES = (
    ("old rule, floor T, ratio/256", lambda d: far_sum(d, 0, 8)),
    ("old rule, ratio/512", lambda d: far_sum(d, 0, 9)),
    ("floor T, 5 far lags", lambda d: far_sum(d, 0, 8, 5)),
    ("strongest far lag, 1/2 of peak", lambda d: far_lag(d, 128)),
    ("floor T + E*/8, ratio/512", lambda d: far_sum(d, 8, 9)),
    ("floor T + 5E*/32, ratio/512", lambda d: far_sum(d, 10, 9)),
    ("floor T + 3E*/16, ratio/512", lambda d: far_sum(d, 12, 9)),
    ("floor T + E*/4, ratio/512", lambda d: far_sum(d, 16, 9)),
    ("sidelobe x4/3, z 1/2, no share", lambda d: sidelobe_rule(d, 1, 11, 0)),
    ("sidelobe x4/3, z 1/2, E*/32", lambda d: sidelobe_rule(d, 1, 11, 2)),
    ("sidelobe x4/3, z 1/2, 3E*/64", lambda d: sidelobe_rule(d, 1, 11, 3)),
    ("sidelobe x4/3, z 1, E*/32", lambda d: sidelobe_rule(d, 2, 11, 2)),
    ("sidelobe x1, z 1/2, E*/32", lambda d: gain_one(d, 1, 85)),
    (CHOSEN, lambda d: gain_one(d, 1, 128)),
    ("sidelobe x1, z 1/2, E*/16", lambda d: gain_one(d, 1, 171)),
    ("sidelobe x1, z 3/4, 3E*/64", lambda d: gain_one(d, 1.5, 128)),
    ("sidelobe x2/3, z 1/2, E*/16", lambda d: sidelobe_rule(d, 1, 12, 4)),
    ("sidelobe x2/3, z 1, E*/16", lambda d: sidelobe_rule(d, 2, 12, 4)),
    ("sidelobe x2/3, z 1, 3E*/32", lambda d: sidelobe_rule(d, 2, 12, 6)),
    ("sidelobe x1, strongest far lag, ratio/1024", lambda d: by_lags(d, "max", 10)),
    ("sidelobe x1, two far lags, ratio/512", lambda d: by_lags(d, "pair", 9)),
    ("sidelobe x1, two far lags, ratio/1024", lambda d: by_lags(d, "pair", 10)),
    ("sidelobe x1, sum or strongest/1024", lambda d: by_lags(d, "sum", 9) | by_lags(d, "max", 10)),
)


def report(name, d, flag):
    final = flag & d["found"]
    scene = d["scene"]
    target = scene == 0

    def pct(mask):
        return 100.0 * final[mask].mean()

    multipath = [pct(scene == s) for s in MULTIPATH]
    return (f"  {name:42s} target {pct(target):5.2f} % (GMSK {pct(target & (d['mod'] == 0)):5.2f}) "
            f"10 dB {pct(scene == 1):4.2f} 30 dB {pct(scene == 2):4.2f} multipath {max(multipath):4.2f} "
            f"(mean {np.mean(multipath):4.2f}) co-channel {pct(scene == 7):5.1f} %")


def study(task):
    """Every rule's figures for one build and one set, as lines of text."""
    antennas, name, mids, count, seed = task
    side = max(sig.far_response(m) for m in mids)
    lines = [f"{antennas} antennas, {name} midambles (far response {side:.3f})"]
    d = collect(antennas, mids, count, seed)
    for rule, fn in RULES:
        flag = fn(d)
        if rule == CHOSEN:
            differ = int(np.sum((flag & ~d["no_burst"].astype(bool)) != d["ambiguous"].astype(bool)))
            if differ:
                lines.append(f"  MISMATCH: {rule} differs from the model's decision on {differ} jobs")
        lines.append(report(rule, d, flag))
    return "\n".join(lines)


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
                    noise = gen.est_model.placed_residual_noise(case.window_i, case.window_q, r["mid_start"], r["starts"],
                                                         r["modulation"], taps, setup.words[0][r["tsc"]],
                                                         setup.pinv(0, r["tsc"]), antennas)
                    flagged += gen.est_model.present(r["peak_energy"], r["region_energy"], noise, setup.ratios[0],
                                                     antennas, True)
            row.append(100.0 * flagged / count)
        print(f"  {delay:5d} " + " ".join(f"{v:8.1f}%" for v in row))


def unit_cases(antennas):
    """The model's final flags on the cases of the unit's co-channel and target tests, drawn as
    their generator draws them, by category."""
    print(f"{antennas} antennas, cases of the unit tests")
    for mode, count in (("cochannel", 1600), ("target", 6000)):
        setup = gen.Setup(antennas, 1)
        if mode == "cochannel":
            gen.mode_cochannel(setup, count)
        else:
            gen.mode_target(setup, count, 3)
        tables = setup.tables()
        flagged = np.zeros(len(setup.categories), dtype=int)
        empty = np.zeros(len(setup.categories), dtype=int)
        total = np.zeros(len(setup.categories), dtype=int)
        for case in setup.cases:
            job = model.Job(case.nominal, case.half, case.bank, case.window_i, case.window_q)
            r = model.decide(job, tables, setup.ratios[0], setup.ratios[1], antennas)
            no_burst, ambiguous = gen.final_decision(setup, case, r)
            total[case.category] += 1
            flagged[case.category] += ambiguous
            empty[case.category] += no_burst
        for k, (name, _, _) in enumerate(setup.categories):
            print(f"  {name:58s} {total[k]:5d} flagged {100.0 * flagged[k] / total[k]:6.2f} % "
                  f"found empty {100.0 * empty[k] / total[k]:6.2f} %")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--antennas", default="1,4")
    parser.add_argument("--count", type=int, default=4000, help="target bursts per set")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--random-sets", type=int, default=4, help="sets of uniformly random sequences")
    parser.add_argument("--property-sets", type=int, default=2, help="random sets drawn within the set property")
    parser.add_argument("--jobs", type=int, default=1, help="builds and sets run side by side")
    parser.add_argument("--pairs", type=int, default=0, help="pairs per cell of the co-channel table instead")
    parser.add_argument("--project-only", action="store_true", help="the project's midambles alone")
    parser.add_argument("--unit-cases", action="store_true", help="the unit tests' co-channel and target cases instead")
    args = parser.parse_args()

    if args.unit_cases:
        for antennas in (int(a) for a in args.antennas.split(",")):
            unit_cases(antennas)
        return 0

    if args.pairs:
        for antennas in (int(a) for a in args.antennas.split(",")):
            pair_table(antennas, sig.search_midambles(gen.MIDAMBLE_SEEDS[0]), args.pairs, args.seed)
        return 0

    sets = [("project", sig.project_midambles()), ("unit testbench", sig.search_midambles(gen.MIDAMBLE_SEEDS[0]))]
    sets += [(f"uniform random {k + 1}", uniform_set(k + 1)) for k in range(args.random_sets)]
    sets += [(f"random within the property {k + 1}", sig.random_midambles(100 + k)) for k in range(args.property_sets)]
    if args.project_only:
        sets = sets[:1]
    tasks = [(int(a), name, mids, args.count, args.seed) for a in args.antennas.split(",") for name, mids in sets]
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            results = pool.map(study, tasks, chunksize=1)
    else:
        results = [study(t) for t in tasks]
    print("\n".join(results))
    return int(any("MISMATCH" in r for r in results))


if __name__ == "__main__":
    sys.exit(main())
