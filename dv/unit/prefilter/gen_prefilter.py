#!/usr/bin/env python3
"""Stimulus and expected values for the prefilter testbenches.

usage: gen_prefilter.py CASE OUTDIR, CASE one of solver, bursts, flow, saturate.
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

SEEDS = {"solver": 4101, "bursts": 4102, "flow": 4103, "saturate": 4104}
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


def solve_all(c, num_taps, sigma2, against_double=True):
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
        if against_double and peak_f > 0 and not saturated:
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
        self.bound_y = BOUND_Y
        self.check_solver = False

    def add(self, profile="urban6", snr=20, taps=7, bank=0, no_burst=False, level=1.0,
            event=EVENT_NONE, delay=0, channel_taps=None, sigma2=None, burst=None, label=None,
            against_double=True):
        rng = self.rng
        c = channel_taps if channel_taps is not None else channel(
            rng, profile, taps, NOMINAL_RMS * level)
        s2 = noise_power(c, snr) if sigma2 is None else sigma2
        zbuf = make_burst(rng, c, s2) if burst is None else burst
        layout = self.layouts[bank]
        job = {"no_burst": no_burst, "bank": bank, "taps": taps, "event": event, "delay": delay,
               "c": c, "sigma2": s2, "z": zbuf, "profile": profile, "snr": snr, "label": label}
        if not no_burst:
            res = solve_all(c, taps, s2, against_double)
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
            f.write(f"{self.bound_y}\n")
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
        if self.check_solver:
            with open(os.path.join(outdir, "solver_exp.txt"), "w") as f:
                for job in self.jobs:
                    if job["no_burst"]:
                        f.write("0\n")
                        continue
                    res = job["res"]
                    er, _ = direction_lines(res["right"], res["right_double"])
                    el, _ = direction_lines(res["left"], res["left_double"])
                    f.write(f"1 {er} {el}\n")
        with open(os.path.join(outdir, "summary.txt"), "w") as f:
            for k, job in enumerate(self.jobs):
                kind = "no burst" if job["no_burst"] else f"{job['profile']} {job['snr']} dB L={job['taps']}"
                if job["label"]:
                    kind = f"{job['label']} L={job['taps']} sigma2={job['sigma2']}"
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


# SATURATION CASE
# Rails that no legal input reaches (positive, negative) with the reason. The test reports the
# range of these steps and asks for hits only on the other rails.
UNREACHABLE = {
    "operand": (True, True, "band, vector and g0 stay below 1.0 (2^44), so the rounded operand "
                "stays below 2^30"),
    "factor": (True, True, "factor and w are at most the root of a pivot below 1.0, so below 2^30"),
    "noise": (True, False, "g0 - g0^2 is at most 1/4, so sigma'^2 stays below 2^22"),
    "row": (True, True, "T is F[i] times the root of a pivot below 1.0, so smaller than F"),
    "filter": (True, True, "the noise floor keeps |F| below 2^9, which is 2^30 in Q10.21"),
}
STEP_NAMES = {
    "operand": "accumulator to operand",
    "factor": "factor column and w",
    "noise": "sigma'^2 clamp",
    "row": "back substitution row",
    "filter": "filter F",
    "taps": "filter taps fq",
    "channel": "shortened channel b",
    "output": "filter output y'",
}

# Six zeros just outside the unit circle, which the right half's filter reflects inside, so
# b[3] of the right half passes -32767. P is just below 2^17, where the floor is still one LSB^2,
# for the highest design SNR the floor allows (51 dB).
STEEP_CHANNEL = (18, -73, 158, -217, 198, -114, 34)

# One-LSB taps under the most noise. A solver product drops a_lo b_lo, which makes the square of
# a small negative w about -2^16, so g0 and sigma'^2 of the right half come out below zero. The
# same error puts the filter (about 10^-6 on the output scale) 50 % off double precision, so the
# model is not held to the bounds here.
FAINT_CHANNEL = [(-1, 1)] + [(0, -1)] * 6


def rotated(taps, turn):
    """Tap k times turn^k, turn one of 1, -1, 1j, -1j."""
    out = []
    for k, v in enumerate(taps):
        z = v * turn ** k
        out.append((int(round(z.real)), int(round(z.imag))))
    return out


def taps_clipped(cd, sigma2, negative):
    M.clear_sat_hits()
    res = M.solve_direction(cd, sigma2)
    peak = max((v for tap in res["f"] for v in tap), key=abs)
    return M.sat_hits["taps"][1 if negative else 0] > 0, abs(peak).bit_length()


def taps_rail_sigma2(cd, negative):
    """A noise power at which the block-scaled filter rounds onto a rail, or None.

    That happens only while the largest part of F lies within 2^(q-1) below a power of two, so we
    find where its bit length steps up and take the last noise power below the step."""
    grid = sorted(set(int(v) for v in np.geomspace(1, 2**32 - 1, 80)))
    last = None
    for sigma2 in grid:
        _, length = taps_clipped(cd, sigma2, negative)
        if last is not None and length != last[1]:
            low, high = last[0], sigma2
            while high - low > 1:
                mid = (low + high) // 2
                if taps_clipped(cd, mid, negative)[1] == last[1]:
                    low = mid
                else:
                    high = mid
            for candidate in (low, high):
                if taps_clipped(cd, candidate, negative)[0]:
                    return candidate
        last = (sigma2, length)
    return None


def taps_rail_job(c, num_taps, negative):
    """The channel, or its negative where the largest part of F has the other sign, with a noise
    power that puts the right half's filter taps on the wanted rail."""
    for sign in (1, -1):
        cs = [(sign * i, sign * q) for i, q in c]
        cd = M.direction_taps(cs, M.effective_taps(num_taps), False)
        sigma2 = taps_rail_sigma2(cd, negative)
        if sigma2 is not None:
            return dict(channel_taps=cs, taps=num_taps, sigma2=sigma2)
    rail = "negative" if negative else "positive"
    raise SystemExit(f"no noise power puts the filter taps on the {rail} rail")


def full_scale_burst(rng):
    """Random samples over the range of ch_iq_t, a third of the parts at -32768 or 32767."""
    zi = rng.integers(-FULL - 1, FULL + 1, M.ZLEN)
    zq = rng.integers(-FULL - 1, FULL + 1, M.ZLEN)
    for part in (zi, zq):
        pick = rng.random(M.ZLEN)
        part[pick < 0.17] = -FULL - 1
        part[pick > 0.83] = FULL
    return [(int(a), int(b)) for a, b in zip(zi, zq)]


def case_saturate(outdir):
    case = Case("saturate")
    case.bound_y = -1.0  # saturated y' is not compared with double precision
    case.check_solver = True
    case.layouts[1] = (0, 0, 0, 26, 122, 148)
    rng = case.rng

    # filter taps on both rails, from a dominant late tap and from a channel with a weak lead
    late = [(1500, -800), (0, 0), (300, 200), (0, 0), (0, 0), (-600, 0), (-26000, 14000)]
    lead = [(3000, 1000), (-20000, 5000), (4000, 0)] + [(0, 0)] * 4
    plan = [
        dict(taps_rail_job(late, 7, False), label="late tap, fq high"),
        dict(taps_rail_job(late, 7, True), label="late tap, fq low"),
        dict(taps_rail_job(lead, 3, False), bank=1, label="weak lead, fq high"),
        dict(taps_rail_job(lead, 3, True), bank=1, label="weak lead, fq low"),
    ]

    # shortened channel on both rails, I and Q, without noise
    for turn, name in ((1, "I low"), (-1, "I high"), (1j, "Q high"), (-1j, "Q low")):
        plan.append(dict(channel_taps=rotated(STEEP_CHANNEL, turn), taps=7, sigma2=0,
                         label=f"steep, b {name}"))
    plan.append(dict(channel_taps=rotated(STEEP_CHANNEL, -1), taps=0, sigma2=1,
                     label="steep, L = 0"))

    # sigma'^2 below zero before the clamp
    plan.append(dict(channel_taps=FAINT_CHANNEL, taps=7, sigma2=2**32 - 1, against_double=False,
                     label="one-LSB taps, most noise"))

    # full-scale bursts through weak, full-scale and empty channels
    full_scale = [
        dict(channel_taps=[(1, 0)] + [(0, 0)] * 6, taps=1, sigma2=0, label="one LSB"),
        dict(channel_taps=[(0, 0)] * 6 + [(-3, 2)], taps=7, sigma2=2, label="tiny last tap"),
        dict(channel_taps=[(-FULL - 1, FULL)] * 7, taps=7, sigma2=0, label="full-scale taps"),
        dict(channel_taps=[(FULL, -FULL - 1), (-FULL - 1, -FULL - 1)] + [(0, 0)] * 5, taps=2,
             sigma2=2**32 - 1, bank=1, label="full-scale taps, most noise"),
        dict(channel_taps=[(0, 0)] * 7, taps=7, sigma2=0, label="zero channel"),
        dict(channel_taps=late, taps=7, sigma2=0, label="late tap"),
        dict(channel_taps=channel(rng, "weak_lead", 7, 300.0), taps=7, sigma2=1,
             label="weak lead at -23 dB"),
    ]
    for extra in full_scale:
        extra["burst"] = full_scale_burst(rng)
    plan += full_scale

    # a burst through a strong channel, 12 times its level
    strong = channel(rng, "urban6", 7, NOMINAL_RMS * 2.0)
    plan.append(dict(channel_taps=strong, taps=7, sigma2=0, label="urban6, burst at 12 x",
                     burst=make_burst(rng, strong, 0, amplitude=12.0)))

    # counts from the expected values of these jobs only
    M.clear_sat_hits()
    for extra in plan:
        case.add(**extra)
    case.write(outdir)

    # step, hits and whether each rail is asked for, then the text the testbench prints
    missing = []
    with open(os.path.join(outdir, "saturation.txt"), "w") as f:
        for step in M.SAT_STEPS:
            positive, negative = M.sat_hits[step]
            low, high = M.sat_range[step]
            skip_positive, skip_negative, reason = UNREACHABLE.get(step, (False, False, ""))
            need = f"{int(not skip_positive)} {int(not skip_negative)}"
            line = (f"{step} {positive} {negative} {need} {STEP_NAMES[step]}: {positive} positive "
                    f"and {negative} negative, values {low} to {high}")
            if skip_positive or skip_negative:
                rails = "rails" if skip_positive and skip_negative else (
                    "positive rail" if skip_positive else "negative rail")
                line += f", {rails} not required because {reason}"
            if (positive == 0 and not skip_positive) or (negative == 0 and not skip_negative):
                missing.append(step)
            f.write(line + "\n")
    if missing:
        print("rails not reached: " + " ".join(missing), file=sys.stderr)


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in SEEDS:
        raise SystemExit(__doc__)
    outdir = sys.argv[2]
    os.makedirs(outdir, exist_ok=True)
    cases = {"solver": case_solver, "bursts": case_bursts, "flow": case_flow,
             "saturate": case_saturate}
    cases[sys.argv[1]](outdir)


if __name__ == "__main__":
    main()
