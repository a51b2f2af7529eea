#!/usr/bin/env python3
"""Stimulus and expected values for the prefilter testbenches.

usage: gen_prefilter.py CASE OUTDIR, CASE one of solver, bursts, flow.
"""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

import pre_model as M  # noqa: E402
from pyrmodel import pulse  # noqa: E402

SEEDS = {"solver": 4101, "bursts": 4102, "flow": 4103}
NOMINAL_RMS = 4096.0  # channel energy at the AGC target, ChW units
FULL = 32767
DEFAULT_LAYOUT = (3, 58, 61, 87, 58, 148)
EVENT_NONE, EVENT_CLEAR, EVENT_RESET = 0, 1, 2

# Delays in symbols and mean powers in dB of the team's multipath profiles.
PROFILES = {
    "single": ((0.0,), (0.0,)),
    "two_path": ((0.0, 2.6), (0.0, -3.0)),
    "urban6": ((0.0, 0.8, 1.7, 2.6, 3.8, 5.0), (-3.0, 0.0, -2.0, -6.0, -8.0, -10.0)),
    "weak_lead": ((0.0, 1.2, 2.9), (-10.0, 0.0, -4.0)),
}
SNRS = (-3, 0, 6, 12, 20, 30, 40)

# Accuracy against double precision by effective SNR (see doc/units/prefilter.rst): upper SNR in
# dB, filter error of its largest tap, shortened channel in LSB, relative noise error (plus 2 LSB),
# leading-tap energy.
BOUNDS = ((32.0, 1.0e-3, 3.0, 5.0e-4, 6.0e-4),
          (42.0, 3.0e-3, 8.0, 3.0e-3, 1.0e-3),
          (99.0, 1.0e-2, 32.0, 1.5e-2, 3.0e-3))
BOUND_Y = 1.0e-2  # y' error power against double precision, of sigma'^2, plus 1 LSB^2
ROOT_MARGIN = 5.0e-3  # roots this close to the unit circle are not classified
SHAPE_MIN = 256.0  # shortened channels weaker than this (rms over the taps, LSB) are not classified


# CHANNELS
def channel(rng, profile, num_taps, level):
    """Symbol-spaced taps c[0..6] (I, Q), zero from num_taps on, total energy level^2."""
    taps = max(1, min(num_taps, M.MAX_TAPS))
    if profile == "random":
        decay = rng.uniform(0.1, 1.0)
        h = (rng.normal(size=M.MAX_TAPS) + 1j * rng.normal(size=M.MAX_TAPS)) * np.exp(
            -decay * np.arange(M.MAX_TAPS))
    elif profile == "faint_lead":
        h = (rng.normal(size=M.MAX_TAPS) + 1j * rng.normal(size=M.MAX_TAPS)) / math.sqrt(2)
        h[0] *= 0.03
    else:
        delays, powers_db = PROFILES[profile]
        p = 10.0 ** (np.asarray(powers_db) / 10.0)
        p /= p.sum()
        offset = rng.uniform(-1.5, -0.5)
        t = np.arange(M.MAX_TAPS) + offset
        h = np.zeros(M.MAX_TAPS, dtype=complex)
        for delay, power in zip(delays, p):
            gain = (rng.normal() + 1j * rng.normal()) * math.sqrt(power / 2.0)
            h += gain * pulse.c0(t - delay)
    h[taps:] = 0.0
    energy = float(np.sum(np.abs(h) ** 2))
    if energy == 0.0:
        h[0] = 1.0
        energy = 1.0
    h *= level / math.sqrt(energy)
    re = np.clip(np.round(h.real), -FULL, FULL).astype(int)
    im = np.clip(np.round(h.imag), -FULL, FULL).astype(int)
    return [(int(a), int(b)) for a, b in zip(re, im)]


def noise_power(c, snr_db):
    power = sum(i * i + q * q for i, q in c)
    return int(min(round(power / 10.0 ** (snr_db / 10.0)), 2**32 - 1))


# DOUBLE-PRECISION CHECKS OF ONE DIRECTION
def schur_stable(b):
    """1 if every root of b[0] z^6 + ... + b[6] lies inside the unit circle, 0 if one lies outside,
    2 if a root is within ROOT_MARGIN of the circle or b is too weak to tell."""
    if float(np.sum(np.abs(np.asarray(b)) ** 2)) < SHAPE_MIN ** 2:
        return 2
    r = M.max_root(b)
    if abs(r - 1.0) < ROOT_MARGIN:
        return 2
    return 1 if r < 1.0 else 0


def bounds_for(cd, sigma2):
    power = sum(i * i + q * q for i, q in cd)
    s2 = max(sigma2, power >> M.S2_FLOOR_SHIFT, 1)
    snr = 10.0 * math.log10(power / s2) if power > 0 else 0.0
    for bound in BOUNDS:
        if snr <= bound[0]:
            return bound[1:]
    return BOUNDS[-1][1:]


def direction_double(cd, sigma2):
    d = M.design_double(cd, sigma2)
    return d, M.lead_energy(d["b"]), schur_stable(d["b"]), bounds_for(cd, sigma2)


def solve_all(c, num_taps, sigma2):
    """Bit-accurate and double-precision results of both directions, with model self-checks."""
    right, left, mean = M.solve(c, num_taps, sigma2)
    taps = M.effective_taps(num_taps)
    out = {"right": right, "left": left, "mean": mean}
    for name, fx, is_left in (("right", right, False), ("left", left, True)):
        cd = M.direction_taps(c, taps, is_left)
        d, lead, stable, bounds = direction_double(cd, sigma2)
        out[name + "_double"] = (d, lead, stable, bounds)
        full = M.design_double_full(cd, sigma2)
        assert np.max(np.abs(full - d["f"])) <= 1e-9 * max(np.max(np.abs(d["f"])), 1e-30), ("full", cd)
        bound_f, bound_b, bound_s2, bound_lead = bounds
        # the fixed-point model against double precision, so a model slip stops the run here
        fx_b = np.array([complex(*v) for v in fx["b"]])
        fx_f = np.array([complex(*v) for v in fx["fq"]]) * 2.0 ** (-fx["shift"])
        peak_f = float(np.max(np.abs(d["f"])))
        saturated = any(abs(v) >= FULL for tap in fx["b"] for v in tap)
        if peak_f > 0 and not saturated:
            assert np.max(np.abs(fx_f - d["f"])) <= bound_f * peak_f, ("f", cd, sigma2)
            assert np.max(np.abs(fx_b - d["b"])) <= bound_b, ("b", cd, sigma2)
            assert abs(fx["sigma2"] - d["sigma2"]) <= bound_s2 * d["sigma2"] + 2, ("s2", cd, sigma2)
            if stable != 2:
                assert abs(M.lead_energy(fx_b) - lead) <= bound_lead, ("lead", cd, sigma2)
            fixed_stable = schur_stable(fx_b)
            assert stable == 2 or fixed_stable == 2 or stable == fixed_stable, ("root", cd, sigma2)
    return out


def direction_lines(fx, dbl):
    d, lead, stable, bounds = dbl
    exact = [fx["shift"], fx["sigma2"]]
    exact += [v for tap in fx["fq"] for v in tap]
    exact += [v for tap in fx["b"] for v in tap]
    double = [f"{v:g}" for v in bounds]
    double += [f"{d['sigma2']:.6f}", f"{lead:.9f}", str(stable)]
    double += [f"{v:.6f}" for z in d["f"] for v in (z.real, z.imag)]
    double += [f"{v:.6f}" for z in d["b"] for v in (z.real, z.imag)]
    return " ".join(str(v) for v in exact), " ".join(double)


# SOLVER CASE
def case_solver(outdir):
    rng = np.random.default_rng(SEEDS["solver"])
    problems = []
    profiles = list(PROFILES) + ["random", "faint_lead"]
    for trial in range(210):
        profile = profiles[trial % len(profiles)]
        taps = M.MAX_TAPS if trial % 3 else int(rng.integers(1, M.MAX_TAPS + 1))
        level = NOMINAL_RMS * 10.0 ** (rng.uniform(-20.0, 6.0) / 20.0)
        c = channel(rng, profile, taps, level)
        snr = SNRS[trial % len(SNRS)]
        problems.append((c, taps, noise_power(c, snr)))
    # edge cases: zero channel, no noise, noise at full range, one tap, L = 0, full-scale taps,
    # a tiny channel, a zero leading tap without noise
    problems.append(([(0, 0)] * 7, 7, 0))
    problems.append(([(0, 0)] * 7, 7, 123456))
    problems.append((channel(rng, "urban6", 7, NOMINAL_RMS), 7, 0))
    problems.append((channel(rng, "two_path", 7, NOMINAL_RMS), 7, 2**32 - 1))
    problems.append(([(4096, -2048)] + [(0, 0)] * 6, 1, 40000))
    problems.append((channel(rng, "weak_lead", 7, NOMINAL_RMS), 0, 3000))
    problems.append(([(FULL, -FULL)] * 7, 7, 2**31))
    problems.append(([(-FULL, FULL), (FULL, FULL)] + [(0, 0)] * 5, 2, 100))
    problems.append((channel(rng, "single", 7, 6.0), 7, 2))
    problems.append(([(0, 0), (3000, 500), (-1200, 800)] + [(0, 0)] * 4, 3, 0))
    # tiny channels without noise, where the floor of one LSB^2 holds the system regular
    problems.append(([(0, 0), (2, -1), (1, 1)] + [(0, 0)] * 4, 3, 0))
    problems.append(([(1, 0)] + [(0, 0)] * 6, 7, 0))
    problems.append((channel(rng, "urban6", 7, 20.0), 7, 0))
    problems.append((channel(rng, "weak_lead", 7, 300.0), 7, 1))

    lines_in, lines_exp, lines_dbl = [], [], []
    for c, taps, sigma2 in problems:
        res = solve_all(c, taps, sigma2)
        lines_in.append(f"{taps} {sigma2} " + " ".join(f"{i} {q}" for i, q in c))
        er, dr = direction_lines(res["right"], res["right_double"])
        el, dl = direction_lines(res["left"], res["left_double"])
        lines_exp.append(f"{res['mean']} {er} {el}")
        lines_dbl.append(f"{dr} {dl}")
    with open(os.path.join(outdir, "solver_in.txt"), "w") as f:
        f.write(f"{len(problems)}\n" + "\n".join(lines_in) + "\n")
    with open(os.path.join(outdir, "solver_exp.txt"), "w") as f:
        f.write("\n".join(lines_exp) + "\n")
    with open(os.path.join(outdir, "solver_dbl.txt"), "w") as f:
        f.write("\n".join(lines_dbl) + "\n")


# BURSTS
def make_burst(rng, c, sigma2, amplitude=1.0):
    """Burst buffer z: symbols -16 .. 163 of random 8PSK through c, plus noise of power sigma2."""
    taps = np.array([complex(i, q) for i, q in c])
    count = M.ZLEN + M.MAX_TAPS
    symbols = np.exp(2j * np.pi * rng.integers(0, 8, count) / 8.0)
    z = np.convolve(symbols, taps)[M.MAX_TAPS : M.MAX_TAPS + M.ZLEN] * amplitude
    sigma = math.sqrt(sigma2 / 2.0)
    z = z + sigma * (rng.normal(size=M.ZLEN) + 1j * rng.normal(size=M.ZLEN))
    zi = np.clip(np.round(z.real), -FULL - 1, FULL).astype(int)
    zq = np.clip(np.round(z.imag), -FULL - 1, FULL).astype(int)
    return [(int(a), int(b)) for a, b in zip(zi, zq)]


def double_output(zbuf, res, num_taps, layout):
    """y' from the double-precision filters, by buffer entry."""
    taps = M.effective_taps(num_taps)
    split, burst_len = M.layout_split(layout)
    zc = np.array([complex(i, q) for i, q in zbuf])

    def z(n):
        j = n + M.ZPAD
        return zc[j] if 0 <= j < M.ZLEN else 0.0

    fr = res["right_double"][0]["f"]
    fl = res["left_double"][0]["f"]
    out = {}
    for n in range(split, burst_len):
        out[n + M.ZPAD] = np.vdot(fr, [z(n + l) for l in range(M.FF_TAPS)])
    for n in range(split - 1, -1, -1):
        out[n + M.ZPAD] = np.vdot(fl, [z(n + taps - 1 - l) for l in range(M.FF_TAPS)])
    return out


class Case:
    def __init__(self, name):
        self.name = name
        self.rng = np.random.default_rng(SEEDS[name])
        self.layouts = [DEFAULT_LAYOUT, DEFAULT_LAYOUT]
        self.jobs = []
        self.ready_pct = 100
        self.free_low_pct = 0
        self.gap_max = 0
        self.check_cycles = 1

    def add(self, profile="urban6", snr=20, taps=7, bank=0, no_burst=False, level=1.0,
            event=EVENT_NONE, delay=0, channel_taps=None, sigma2=None):
        rng = self.rng
        c = channel_taps if channel_taps is not None else channel(
            rng, profile, taps, NOMINAL_RMS * level)
        s2 = noise_power(c, snr) if sigma2 is None else sigma2
        zbuf = make_burst(rng, c, s2)
        layout = self.layouts[bank]
        job = {"no_burst": no_burst, "bank": bank, "taps": taps, "event": event, "delay": delay,
               "c": c, "sigma2": s2, "z": zbuf, "profile": profile, "snr": snr}
        if not no_burst:
            res = solve_all(c, taps, s2)
            job["res"] = res
            job["y"] = M.filter_burst(zbuf, res["right"], res["left"], taps, layout)
            job["y_double"] = double_output(zbuf, res, taps, layout)
        self.jobs.append(job)

    def write(self, outdir):
        with open(os.path.join(outdir, "config.txt"), "w") as f:
            f.write(f"{len(self.jobs)} {self.ready_pct} {self.free_low_pct} {self.gap_max} "
                    f"{self.check_cycles}\n")
            for layout in self.layouts:
                f.write(" ".join(str(v) for v in layout) + "\n")
            f.write(f"{BOUND_Y}\n")
        with open(os.path.join(outdir, "jobs.txt"), "w") as f:
            for job in self.jobs:
                f.write(f"{int(job['no_burst'])} {job['bank']} {job['taps']} {job['event']} "
                        f"{job['delay']} {job['sigma2']}\n")
                f.write(" ".join(f"{i} {q}" for i, q in job["c"]) + "\n")
                f.write(" ".join(f"{i} {q}" for i, q in job["z"]) + "\n")
        with open(os.path.join(outdir, "expected.txt"), "w") as f:
            for job in self.jobs:
                if job["no_burst"]:
                    f.write("0 0\n\n\n")
                    continue
                res = job["res"]
                f.write(f"{len(job['y'])} {res['mean']}\n")
                f.write(" ".join(f"{i} {q}" for i, q in res["right"]["b"] + res["left"]["b"]) + "\n")
                entries = sorted(job["y"])
                f.write(" ".join(f"{e} {job['y'][e][0]} {job['y'][e][1]} "
                                 f"{job['y_double'][e].real:.4f} {job['y_double'][e].imag:.4f}"
                                 for e in entries) + "\n")
        with open(os.path.join(outdir, "summary.txt"), "w") as f:
            for k, job in enumerate(self.jobs):
                kind = "no burst" if job["no_burst"] else f"{job['profile']} {job['snr']} dB L={job['taps']}"
                f.write(f"job {k}: {kind} bank {job['bank']} event {job['event']}\n")


def case_bursts(outdir):
    case = Case("bursts")
    # bank 1: midamble at the start, so the left half holds 13 symbols
    case.layouts[1] = (0, 0, 0, 26, 122, 148)
    profiles = list(PROFILES) + ["random", "faint_lead"]
    for k in range(24):
        profile = profiles[k % len(profiles)]
        snr = (0, 6, 12, 20, 30, 40)[k % 6]
        taps = M.MAX_TAPS if k % 4 else 3 + k % 5
        case.add(profile, snr, taps, bank=int(k % 5 == 4), level=10.0 ** (case.rng.uniform(-12, 4) / 20))
    case.write(outdir)


def case_flow(outdir):
    case = Case("flow")
    case.ready_pct = 45
    case.free_low_pct = 50
    case.gap_max = 3
    case.check_cycles = 0
    # bank 1: midamble near the end of a 135-symbol burst, so the right half is short
    case.layouts[1] = (0, 109, 109, 135, 0, 135)
    plan = [
        dict(), dict(no_burst=True), dict(bank=1), dict(), dict(taps=5),
        dict(event=EVENT_CLEAR, delay=300), dict(), dict(no_burst=True), dict(no_burst=True),
        dict(bank=1, taps=4), dict(), dict(event=EVENT_RESET, delay=1250), dict(), dict(),
        dict(event=EVENT_CLEAR, delay=1150), dict(bank=1), dict(no_burst=True), dict(),
        dict(event=EVENT_RESET, delay=40), dict(), dict(taps=2), dict(bank=1), dict(),
        dict(no_burst=True), dict(taps=1), dict(event=EVENT_CLEAR, delay=2500), dict(), dict(bank=1),
        dict(event=EVENT_RESET, delay=-1), dict(), dict(taps=6),
    ]
    for k, extra in enumerate(plan):
        profile = list(PROFILES)[k % len(PROFILES)]
        case.add(profile, (6, 12, 20, 30)[k % 4], **extra)
    case.write(outdir)


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in SEEDS:
        raise SystemExit(__doc__)
    outdir = sys.argv[2]
    os.makedirs(outdir, exist_ok=True)
    {"solver": case_solver, "bursts": case_bursts, "flow": case_flow}[sys.argv[1]](outdir)


if __name__ == "__main__":
    main()
