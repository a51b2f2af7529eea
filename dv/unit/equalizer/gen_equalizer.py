#!/usr/bin/env python3
"""Stimulus and expected symbols for the equalizer testbench.

usage: gen_equalizer.py CASE OUTDIR, CASE one of gmsk, 8psk, stress, flow, lopsided.
"""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

import eq_model  # noqa: E402
from pyrmodel import pulse, tables  # noqa: E402

ZPAD = eq_model.ZPAD
BURST_SYMBOLS = 148
ZLEN = BURST_SYMBOLS + 2 * ZPAD
MAX_TAPS = 7
FULL = 32767
AMPLITUDE = 4096.0  # rms of the noiseless prefiltered signal, ChW units

# Path delays in symbols and mean powers in dB, spreads up to 5 symbols.
PROFILES = {
    "single": [(0.0, 0.0)],
    "urban": [(0.0, 0.0), (0.6, -2.0), (1.3, -4.0), (2.1, -7.0), (3.4, -10.0), (5.0, -14.0)],
    "hilly": [(0.0, 0.0), (0.4, -3.0), (4.3, -6.0), (5.0, -9.0)],
    "two_ray": [(0.0, 0.0), (5.0, -3.0)],
    "weak_lead": None,  # shortened channel with a weak first tap, drawn directly
}

DEFAULT_LAYOUT = (3, 58, 61, 87, 58, 148)
CYCLE_BUDGET = 3000  # per 8PSK burst
LONE_HALF_BOUND = 3520  # 8PSK burst whose 122 data symbols lie in one half
# Resets placed by the testbench: a number of cycles after the job's output job transfer, while
# its trellis runs, or after a number of its symbols have left.
EVENT_NONE, EVENT_CLEAR_RUN, EVENT_RESET_RUN, EVENT_CLEAR_OUT, EVENT_RESET_OUT = 0, 1, 2, 3, 4


# CHANNELS
def min_phase(h):
    roots = np.roots(h)
    outside = np.abs(roots) > 1.0
    gain = h[0] * np.prod(-roots[outside])
    roots[outside] = 1.0 / np.conj(roots[outside])
    poly = np.poly(roots)
    out = poly * gain
    # Same magnitude response, so rescale to the input energy.
    return out * math.sqrt(np.sum(np.abs(h) ** 2) / np.sum(np.abs(out) ** 2))


def shortened_channel(rng, profile):
    if profile == "weak_lead":
        mags = np.array([0.3, 1.0, 0.6, 0.35, 0.2, 0.12, 0.06])
        taps = mags * np.exp(2j * np.pi * rng.random(MAX_TAPS))
    else:
        paths = PROFILES[profile]
        t = np.arange(-3, 10)
        h = np.zeros(len(t), dtype=complex)
        for delay, power_db in paths:
            gain = math.sqrt(10 ** (power_db / 10) / 2) * (rng.normal() + 1j * rng.normal())
            h += gain * pulse.c0(t - delay)
        h = h[np.abs(h) > 1e-6 * np.max(np.abs(h))]
        taps = min_phase(h)[:MAX_TAPS]
        taps = np.concatenate([taps, np.zeros(MAX_TAPS - len(taps))])
    taps = taps / math.sqrt(np.sum(np.abs(taps) ** 2)) * AMPLITUDE
    return np.round(taps.real).astype(int) + 1j * np.round(taps.imag).astype(int)


# BURSTS
def make_burst(rng, gmsk, midamble_bits, layout, profile, snr_db, amplitude=1.0, trivial=False):
    train_start, burst_len = layout[2], layout[5]
    if gmsk:
        data = rng.integers(0, 2, BURST_SYMBOLS)
        points = 4 * data
        states = data.copy()
    else:
        states = rng.integers(0, 8, BURST_SYMBOLS)
        points = states.copy()
    for k in range(26):
        bit = midamble_bits[k]
        points[train_start + k] = 4 * bit
        states[train_start + k] = bit if gmsk else 4 * bit
    symbols = np.exp(2j * np.pi * points / 8.0)
    b_right = shortened_channel(rng, profile) * amplitude
    b_left = shortened_channel(rng, profile) * amplitude
    b_right = np.clip(b_right.real, -FULL - 1, FULL) + 1j * np.clip(b_right.imag, -FULL - 1, FULL)
    b_left = np.clip(b_left.real, -FULL - 1, FULL) + 1j * np.clip(b_left.imag, -FULL - 1, FULL)
    energy = np.mean([np.sum(np.abs(b_right) ** 2), np.sum(np.abs(b_left) ** 2)])
    sigma = math.sqrt(energy / 10 ** (snr_db / 10) / 2)

    split = train_start + 13
    samples = []
    for entry in range(ZLEN):
        n = entry - ZPAD
        if n < 0 or n >= burst_len:
            value = rng.normal(scale=AMPLITUDE) + 1j * rng.normal(scale=AMPLITUDE)
        else:
            value = 0j
            for k in range(MAX_TAPS):
                if n < split:
                    m = n + k
                    taps = b_left
                else:
                    m = n - k
                    taps = b_right
                if 0 <= m < BURST_SYMBOLS:
                    value += taps[k] * symbols[m]
            value += sigma * (rng.normal() + 1j * rng.normal())
        samples.append(value)
    samples = np.array(samples)
    yi = np.clip(np.round(samples.real), -FULL - 1, FULL).astype(int)
    yq = np.clip(np.round(samples.imag), -FULL - 1, FULL).astype(int)
    sigma2 = min(int(round(2 * sigma * sigma)), 2**32 - 1)
    return {
        "gmsk": gmsk,
        "states": states,
        "b_right": [(int(c.real), int(c.imag)) for c in b_right],
        "b_left": [(int(c.real), int(c.imag)) for c in b_left],
        "samples": list(zip(yi.tolist(), yq.tolist())),
        "sigma2": sigma2,
    }


# CASES
class Case:
    def __init__(self, name, seed):
        self.name = name
        self.rng = np.random.default_rng(seed)
        mids = tables.search_midambles()
        self.midambles = [[int((1 - v) // 2) for v in m] for m in mids]
        self.layouts = [DEFAULT_LAYOUT, DEFAULT_LAYOUT]
        self.jobs = []
        self.ready_pct = 100
        self.gap_max = 0
        self.cycle_bound = [0, 0]  # per table bank, for 8PSK bursts with the output always ready
        self.min_saturated = 0

    def add(self, gmsk, profile, snr_db, bank=0, tsc=None, amplitude=1.0, no_burst=False,
            event=EVENT_NONE, event_delay=0, check_tx=False):
        tsc = int(self.rng.integers(0, 8)) if tsc is None else tsc
        layout = self.layouts[bank]
        burst = make_burst(self.rng, gmsk, self.midambles[tsc], layout, profile, snr_db, amplitude)
        if no_burst:
            expected = []
        else:
            model = eq_model.Burst(gmsk, self.midambles[tsc], layout[2], layout[5],
                                   burst["b_right"], burst["b_left"], burst["samples"])
            expected = model.equalize()
        tx = {n: int(burst["states"][n]) for n in range(BURST_SYMBOLS)}
        if check_tx and not no_burst:
            wrong = sum(1 for n, d, _, _ in expected if d != tx[n])
            if wrong:
                raise SystemExit(f"{self.name}: model makes {wrong} errors on a high-SNR burst "
                                 f"({profile}, {snr_db} dB); choose a cleaner case")
        self.jobs.append({
            "no_burst": no_burst, "gmsk": gmsk, "tsc": tsc, "bank": bank, "event": event,
            "event_delay": event_delay, "burst": burst, "expected": expected, "tx": tx,
            "check_tx": check_tx and not no_burst, "profile": profile, "snr": snr_db,
        })

    def write(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "tables.txt"), "w") as f:
            for bank in range(2):
                f.write(" ".join(str(v) for v in self.layouts[bank]) + "\n")
            for bank in range(2):
                for tsc in range(8):
                    word = sum(bit << k for k, bit in enumerate(self.midambles[tsc]))
                    f.write(f"{word}\n")
        with open(os.path.join(outdir, "jobs.txt"), "w") as f:
            f.write(f"{len(self.jobs)} {self.ready_pct} {self.gap_max} {self.cycle_bound[0]} "
                    f"{self.cycle_bound[1]} {self.min_saturated}\n")
            for job in self.jobs:
                burst = job["burst"]
                f.write(f"{int(job['no_burst'])} {int(job['gmsk'])} {job['tsc']} {job['bank']} "
                        f"{job['event']} {job['event_delay']} {burst['sigma2']}\n")
                f.write(" ".join(f"{i} {q}" for i, q in burst["b_right"]) + "\n")
                f.write(" ".join(f"{i} {q}" for i, q in burst["b_left"]) + "\n")
                f.write(" ".join(f"{i} {q}" for i, q in burst["samples"]) + "\n")
        with open(os.path.join(outdir, "expected.txt"), "w") as f:
            for job in self.jobs:
                exp = job["expected"]
                f.write(f"{len(exp)} {int(job['check_tx'])}\n")
                for k, (n, decision, metric, error) in enumerate(exp):
                    last = int(k == len(exp) - 1)
                    f.write(f"{n} {decision} {' '.join(str(m) for m in metric)} {error} {last} "
                            f"{job['tx'][n]}\n")
        with open(os.path.join(outdir, "summary.txt"), "w") as f:
            for k, job in enumerate(self.jobs):
                kind = "no burst" if job["no_burst"] else ("GMSK" if job["gmsk"] else "8PSK")
                f.write(f"job {k}: {kind} {job['profile']} {job['snr']} dB bank {job['bank']} "
                        f"event {job['event']}\n")


def case_modulation(gmsk, seed):
    case = Case("gmsk" if gmsk else "8psk", seed)
    # Bank 1 has halves of different lengths.
    case.layouts[1] = (2, 50, 52, 78, 64, 142)
    snrs = (30, 12, 6, 2) if gmsk else (35, 20, 12, 6)
    for profile in PROFILES:
        for snr in snrs:
            case.add(gmsk, profile, snr, check_tx=(snr == snrs[0]))
    for profile in ("urban", "weak_lead"):
        case.add(gmsk, profile, snrs[0], bank=1, check_tx=True)
        case.add(gmsk, profile, snrs[2], bank=1)
    if not gmsk:
        case.cycle_bound[0] = CYCLE_BUDGET
    return case


def case_lopsided(seed):
    case = Case("lopsided", seed)
    # Bank 0 runs one 122-symbol half alone, bank 1 has the most lopsided layout the budget covers.
    case.layouts[0] = (0, 0, 0, 26, 122, 148)
    case.layouts[1] = (0, 26, 26, 52, 96, 148)
    for profile in PROFILES:
        case.add(False, profile, 20, bank=0)
        case.add(False, profile, 20, bank=1)
    case.add(False, "urban", 35, bank=0, check_tx=True)
    case.add(False, "urban", 35, bank=1, check_tx=True)
    case.cycle_bound = [LONE_HALF_BOUND, CYCLE_BUDGET]
    return case


def case_stress(seed):
    case = Case("stress", seed)
    # Bank 1 puts the whole burst in the right half.
    case.layouts[1] = (0, 0, 0, 26, 122, 148)
    case.ready_pct = 60
    for gmsk in (False, True):
        for profile in ("urban", "two_ray", "weak_lead"):
            case.add(gmsk, profile, -5)
            case.add(gmsk, profile, 0, amplitude=3.5)
        case.add(gmsk, "hilly", -10, amplitude=7.0)
        case.add(gmsk, "urban", 10, bank=1)
    case.min_saturated = 200
    return case


def case_flow(seed):
    case = Case("flow", seed)
    # Bank 1 has one-symbol halves.
    case.layouts[1] = (0, 0, 1, 27, 1, 28)
    case.ready_pct = 45
    case.gap_max = 3
    plan = [
        dict(gmsk=False, profile="urban", snr=20),
        dict(gmsk=True, profile="hilly", snr=10),
        dict(gmsk=False, profile="single", snr=25, no_burst=True),
        dict(gmsk=False, profile="two_ray", snr=15),
        dict(gmsk=True, profile="urban", snr=12, bank=1),
        dict(gmsk=False, profile="weak_lead", snr=25, bank=1),
        dict(gmsk=True, profile="single", snr=8, no_burst=True),
        dict(gmsk=True, profile="single", snr=8, no_burst=True),
        dict(gmsk=False, profile="urban", snr=15, event=EVENT_CLEAR_RUN, event_delay=700),
        dict(gmsk=False, profile="hilly", snr=18),
        dict(gmsk=True, profile="two_ray", snr=10),
        dict(gmsk=True, profile="urban", snr=10, event=EVENT_CLEAR_OUT, event_delay=40),
        dict(gmsk=False, profile="urban", snr=22),
        dict(gmsk=False, profile="two_ray", snr=16, event=EVENT_RESET_RUN, event_delay=1200),
        dict(gmsk=True, profile="weak_lead", snr=14),
        dict(gmsk=False, profile="single", snr=25, no_burst=True),
        dict(gmsk=False, profile="hilly", snr=20, event=EVENT_RESET_OUT, event_delay=90),
        dict(gmsk=False, profile="weak_lead", snr=24),
        dict(gmsk=True, profile="two_ray", snr=11),
        dict(gmsk=True, profile="hilly", snr=9),
        dict(gmsk=False, profile="urban", snr=13, bank=1),
        dict(gmsk=False, profile="two_ray", snr=19),
        dict(gmsk=True, profile="single", snr=5, no_burst=True),
        dict(gmsk=True, profile="urban", snr=7),
    ]
    for item in plan:
        case.add(item["gmsk"], item["profile"], item["snr"], bank=item.get("bank", 0),
                 no_burst=item.get("no_burst", False), event=item.get("event", EVENT_NONE),
                 event_delay=item.get("event_delay", 0))
    return case


def main():
    if len(sys.argv) != 3:
        raise SystemExit(__doc__)
    name, outdir = sys.argv[1], sys.argv[2]
    builders = {
        "gmsk": lambda: case_modulation(True, 3101),
        "8psk": lambda: case_modulation(False, 3102),
        "stress": lambda: case_stress(3103),
        "flow": lambda: case_flow(3104),
        "lopsided": lambda: case_lopsided(3105),
    }
    if name not in builders:
        raise SystemExit(f"unknown case {name}")
    builders[name]().write(outdir)


if __name__ == "__main__":
    main()
