#!/usr/bin/env python3
"""Timing and presence estimators from the LS taps around the sync peak, at Eb/N0 3 dB.

usage: timing_study.py [--antennas 1,4] [--count N] [--empty N] [--taps L] [--seed N]
"""

import argparse
import math
import sys

import numpy as np

import sync_gen as gen
import sync_model as model
import sync_signal as sig
from sync_gen import est_model

PINV_SHIFT = 15
CH_MAX = (1 << 15) - 1


def pinv_table(word, taps):
    """Q1.15 pseudo-inverse, taps x (27 - taps), as the register block holds it."""
    train = np.array([1 - 2 * ((word >> b) & 1) for b in range(26)], dtype=float)
    n_obs = 27 - taps
    a = np.array([[train[taps - 1 + n - k] for k in range(taps)] for n in range(n_obs)])
    p = np.linalg.solve(a.T @ a, a.T)
    return np.clip(np.floor(p * 32768 + 0.5), -32768, 32767).astype(np.int64)


def ls_fit(case, r, words, taps, antennas):
    """Integer LS taps of every stream as the estimator forms them, and the fit statistics."""
    n_obs = 27 - taps
    streams = 2 * antennas
    word = words[case.bank][r["tsc"]]
    pinv = pinv_table(word, taps)
    yi = np.zeros((streams, n_obs), dtype=np.int64)
    yq = np.zeros((streams, n_obs), dtype=np.int64)
    j = np.arange(2 * n_obs)
    addr = (r["mid_start"] + j) & model.ADDR_MASK
    for a in range(antennas):
        di, dq = model.derotate(case.window_i[a, addr], case.window_q[a, addr], addr & 31, r["modulation"])
        yi[2 * a + (j & 1), j >> 1] = di
        yq[2 * a + (j & 1), j >> 1] = dq
    hi = np.clip((yi @ pinv.T + (1 << 14)) >> PINV_SHIFT, -CH_MAX - 1, CH_MAX)
    hq = np.clip((yq @ pinv.T + (1 << 14)) >> PINV_SHIFT, -CH_MAX - 1, CH_MAX)
    train = np.array([1 - 2 * ((word >> b) & 1) for b in range(26)], dtype=np.int64)
    a_mat = np.array([[train[taps - 1 + n - k] for k in range(taps)] for n in range(n_obs)])
    ei = yi - hi @ a_mat.T
    eq = yq - hq @ a_mat.T
    energy = int(np.sum(hi * hi + hq * hq))
    resid = int(np.sum(ei * ei + eq * eq))
    # Tap position j = 2k + p, energy summed over antennas
    tap_energy = np.zeros(2 * taps, dtype=np.int64)
    for p in range(2):
        tap_energy[p::2] = np.sum(hi[p::2] ** 2 + hq[p::2] ** 2, axis=0)
    taps_c = np.zeros((antennas, 2 * taps), dtype=complex)
    for a in range(antennas):
        for p in range(2):
            taps_c[a, p::2] = hi[2 * a + p] + 1j * hq[2 * a + p]
    return energy, resid, tap_energy, taps_c


def gauss_fit(e, j):
    """Parabola through the natural log of three energies, offset of the vertex from j."""
    if j <= 0 or j >= len(e) - 1:
        return 0.0
    lv = np.log(np.maximum(e[j - 1 : j + 2].astype(float), 1.0))
    a = max(lv[1] - lv[0], 0.0)
    b = max(lv[1] - lv[2], 0.0)
    return 0.0 if a + b == 0 else 0.5 * (a - b) / (a + b)


def gauss_fit_coded(e, j):
    """The same with the unit's log (1/64 dB) and its rounding to 1/256 sample."""
    if j <= 0 or j >= len(e) - 1:
        return 0
    level = [model.log_db(max(int(e[j + k]), 1)) for k in (-1, 0, 1)]
    a = max(level[1] - level[0], 0)
    b = max(level[1] - level[2], 0)
    den = a + b
    if den == 0:
        return 0
    quot = (256 * abs(a - b) + den) // (2 * den)
    return quot if a >= b else -quot


CURVATURE = 0.5058  # -d2/dx2 of ln |g(x)|^2 at the peak, per sample^2, fitted over +-1 sample


def curvature_fit(e, j):
    """Vertex of a parabola of known curvature through the log energies either side of j."""
    if j <= 0 or j >= len(e) - 1:
        return 0.0
    up = math.log(max(float(e[j + 1]), 1.0))
    down = math.log(max(float(e[j - 1]), 1.0))
    return float(np.clip((up - down) / (4 * CURVATURE), -0.75, 0.75))


def linear_fit(e, j):
    if j <= 0 or j >= len(e) - 1:
        return 0.0
    y0, y1, y2 = (float(v) for v in e[j - 1 : j + 2])
    den = y0 - 2 * y1 + y2
    return 0.0 if den == 0 else float(np.clip(0.5 * (y0 - y2) / den, -0.5, 0.5))


PULSE_GRID = np.arange(-64, 65) / 128.0  # 1/128 sample steps over one sample


ROTATION = (math.pi / 2, 3 * math.pi / 8)  # per symbol, removed by the derotator


def pulse_fit(taps_c, j, modulation):
    """Delay that maximizes the matched-pulse energy over all 2L taps, near tap j. The
    derotated pulse carries the rotation across its own span."""
    n = taps_c.shape[1]
    pos = np.arange(n)
    best, best_tau = -1.0, 0.0
    for d in PULSE_GRID:
        tau = j + d
        x = (pos - tau) / 2.0
        g = sig.filtered_pulse(x) * np.exp(-1j * ROTATION[modulation] * x)
        score = float(np.sum(np.abs(taps_c @ np.conj(g)) ** 2) / np.sum(np.abs(g) ** 2))
        if score > best:
            best, best_tau = score, d
    return best_tau


def cochannel_case(setup, cat):
    """Equal-power pair with the same midamble 8 to 16 symbols apart, at 10 dB."""
    rng = setup.rng
    case = gen.Case(cat)
    case.modulation = int(rng.integers(2))
    case.tsc = int(rng.integers(8))
    case.nominal = 2 * sig.WIN_PRE
    case.half = int(rng.integers(2))
    case.offset_hz = rng.uniform(-gen.MAX_OFFSET_HZ, gen.MAX_OFFSET_HZ)
    delay = rng.uniform(16.0, 32.0)
    first = rng.uniform(-16.0, 16.0 - delay)
    gen.burst_window(setup, case, [(case.modulation, case.tsc, "single", first, 0.0),
                                   (case.modulation, case.tsc, "single", first + delay, 0.0)], gen.COCHANNEL_EBN0)
    case.present = True
    return case


def run(antennas, count, empties, taps, seed, pulse_count, profile="single"):
    setup = gen.Setup(antennas, seed, num_taps=(taps, taps))
    tables = setup.tables()
    nb, amb = setup.ratios
    cat_b = setup.category("b", gen.KIND_BURST, 995)
    cat_e = setup.category("e", gen.KIND_EMPTY, 990)
    rows = []
    for k in range(count + empties):
        if k < count and profile == "cochannel":
            case = cochannel_case(setup, cat_b)
        elif k < count:
            case = gen.random_burst_case(setup, cat_b, gen.RATE_EBN0, profile)
        else:
            case = gen.empty_case(setup, cat_e, gen.RATE_EBN0)
        job = model.Job(case.nominal, case.half, case.bank, case.window_i, case.window_q)
        region_energy, lag_energy = model.energies(job, tables)
        r = model.decide(job, tables, nb, amb, antennas, lag_energy, region_energy)
        r["lag_energy"] = lag_energy

        # LS window at the start the channel estimator chooses
        table = np.asarray(setup.pinv(case.bank, r["tsc"]))
        found = est_model.search(case.window_i, case.window_q, r["mid_start"], r["starts"], r["modulation"], taps,
                                 setup.words[case.bank][r["tsc"]], lambda k, n: table[k, n], antennas)
        r["window_start"] = r["first_start"] + found["choice"]
        r["mid_start"] = found["mid_start"]
        energy, resid, tap_energy, taps_c = ls_fit(case, r, setup.words, taps, antennas)

        base = 256 * (r["window_start"] - model.LAG_NOMINAL) - 128 * case.half
        jmax = int(np.argmax(tap_energy))
        jsync = r["peak_lag"] - r["window_start"]
        est = {
            "sync": r["timing"],
            "ls_gauss_max": base + 256 * jmax + gauss_fit_coded(tap_energy, jmax),
            "ls_gauss_sync": base + 256 * jsync + gauss_fit_coded(tap_energy, jsync),
            "ls_linear_max": base + 256 * (jmax + linear_fit(tap_energy, jmax)),
            "ls_curv_max": base + 256 * (jmax + curvature_fit(tap_energy, jmax)),
        }
        e_sync = r["lag_energy"][r["modulation"], r["tsc"]]
        est["sync_curv"] = 256 * (r["peak_lag"] - model.LAG_NOMINAL + curvature_fit(e_sync, r["peak_lag"])) - 128 * case.half
        est["mean_sync_ls"] = 0.5 * (est["sync"] + est["ls_gauss_max"])

        est["ls_pulse_max"] = math.nan
        if k < pulse_count:
            est["ls_pulse_max"] = base + 256 * (jmax + pulse_fit(taps_c, jmax, r["modulation"]))
        rows.append({
            "present": case.present,
            "mod": case.modulation,
            "right": (r["modulation"] == case.modulation) and (r["tsc"] == case.tsc),
            "truth": case.truth * 256,
            "est": est,
            "best_win": r["peak_energy"],
            "region": r["region_energy"],
            "fit": energy,
            "resid": resid,
            "peak3": int(np.sum(tap_energy[max(jmax - 1, 0) : jmax + 2])),
            "noise_total": est_model.residual_noise(case.window_i, case.window_q, r["mid_start"] - 2 * (taps - 1),
                                                    r["modulation"], taps, setup.words[case.bank][r["tsc"]],
                                                    setup.pinv(case.bank, r["tsc"]), antennas),
            "ambiguous": r["ambiguous"],
        })
    return rows


def chosen_rule(row, antennas, gain=None):
    """Presence after the sync pre-screen and the channel estimator's two tests."""
    ratio = gen.RESET_RATIOS[0]
    if (row["best_win"] << model.NOBURST_SHIFT[antennas]) <= ratio * row["region"]:
        return False
    gain = est_model.PRESENCE_GAIN[antennas] if gain is None else gain
    strict = (row["best_win"] << est_model.strict_shift(antennas, row["ambiguous"])) > ratio * row["region"]
    return strict or row["best_win"] * gain > ratio * row["noise_total"]


def upper_bound(k, n, z=1.6449):
    """One-sided 95 % Wilson upper bound of a proportion."""
    return 1.0 - lower_bound(n - k, n, z)


def lower_bound(k, n, z=1.6449):
    """One-sided 95 % Wilson lower bound of a proportion."""
    if n == 0:
        return 0.0
    p = k / n
    den = 1 + z * z / n
    centre = p + z * z / (2 * n)
    return (centre - z * math.sqrt(p * (1 - p) / n + z * z / (4 * n * n))) / den


def report(antennas, rows, taps, profile="single"):
    bursts = [r for r in rows if r["present"]]
    empties = [r for r in rows if not r["present"]]
    print(f"== {antennas} antenna(s), L = {taps}, {len(bursts)} bursts, {len(empties)} empty windows")
    names = list(bursts[0]["est"].keys()) if profile != "cochannel" else []
    for name in names:
        for mod, label in ((0, "GMSK"), (1, "8PSK")):
            sel = [r for r in bursts if r["mod"] == mod and r["right"] and not math.isnan(r["est"][name])]
            if not sel:
                continue
            err = np.array([r["est"][name] - r["truth"] for r in sel])
            miss = np.mean(np.abs(err) > 128) * 100
            gross = np.mean(np.abs(err) > 256) * 100
            core = err[np.abs(err) <= 256]
            print(f"timing {name:14s} {label}: bias {np.mean(core):6.1f} std {np.std(core):6.1f} "
                  f"beyond half a sample {miss:5.2f} %, beyond one sample {gross:5.2f} %")
    nb = gen.RESET_RATIOS[0]
    base_shift = model.NOBURST_SHIFT[antennas]
    if not empties:
        found = [chosen_rule(r, antennas) for r in bursts]
        amb = sum(f and r["ambiguous"] for f, r in zip(found, bursts))
        right = sum(f and r["right"] for f, r in zip(found, bursts))
        print(f"chosen rule: no burst {len(bursts) - sum(found)}/{len(bursts)}, ambiguous {amb}, "
              f"present with modulation and TSC right {right}")
        old = sum((r["best_win"] << (base_shift - 2)) <= nb * r["region"] for r in bursts)
        print(f"sync unit alone (k = {base_shift - 2}): no burst {old}/{len(bursts)}")
        return
    # Other presence statistics against the residual, as the miss rate at 1 % and 0.5 % false alarms
    variants = {
        "full fit / residual": lambda r: r["fit"] / max(r["resid"], 1),
        "three taps at the peak / residual": lambda r: r["peak3"] / max(r["resid"], 1),
        "sync window / residual": lambda r: r["best_win"] / max(r["resid"], 1),
        "sync window / region": lambda r: r["best_win"] / max(r["region"], 1),
    }
    for label, fn in variants.items():
        se = np.array([fn(r) for r in empties])
        sb = np.array([fn(r) for r in bursts])
        for fa in (1.0, 0.5):
            limit = np.percentile(se, 100 - fa)
            print(f"presence {label:34s} at {fa:3.1f} % false alarms: bursts missed {np.mean(sb <= limit) * 100:5.2f} %")
    # The chosen rule: the sync pre-screen, then the strict region test or the fit test
    for gain in sorted({32, 40, 48, 56, 64, 80, est_model.PRESENCE_GAIN[antennas]}):
        fa = sum(chosen_rule(r, antennas, gain) for r in empties)
        miss = sum(not chosen_rule(r, antennas, gain) for r in bursts)
        mark = " (chosen)" if gain == est_model.PRESENCE_GAIN[antennas] else ""
        print(f"rule A {est_model.STRICT_SHIFT[antennas]} Q {gain}{mark}: false alarms {fa}/{len(empties)} "
              f"{fa / len(empties) * 100:5.2f} %, bursts missed {miss}/{len(bursts)} {miss / len(bursts) * 100:5.2f} %, "
              f"95 % upper bound of false alarms {upper_bound(fa, len(empties)) * 100:5.2f} %")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--antennas", default="1,4")
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--empty", type=int, default=2000)
    parser.add_argument("--taps", type=int, default=7)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--pulse-count", type=int, default=0, help="bursts that also get the slow pulse fit")
    parser.add_argument("--profile", default="single", help="channel profile of the bursts, or cochannel")
    parser.add_argument("--dump", default="", help="write the per-burst statistics to this .npz file")
    args = parser.parse_args()
    for ant in (int(a) for a in args.antennas.split(",")):
        rows = run(ant, args.count, args.empty, args.taps, args.seed, args.pulse_count, args.profile)
        if args.dump:
            keys = ("present", "mod", "right", "truth", "best_win", "region", "fit", "resid", "noise_total", "ambiguous")
            np.savez(f"{args.dump}_a{ant}.npz", **{k: np.array([r[k] for r in rows], dtype=object) for k in keys},
                     est=np.array([[r["est"][n] for n in rows[0]["est"]] for r in rows], dtype=float),
                     est_names=np.array(list(rows[0]["est"].keys())))
        report(ant, rows, args.taps, args.profile)
    return 0


if __name__ == "__main__":
    sys.exit(main())
