#!/usr/bin/env python3
"""Frequency loop study on the model: the per-burst estimate, the cost of a residual
frequency, and the loop's pull-in, noise and tracking with the estimate's spread.

usage: loop_study.py [--bursts N] [--runs N] [--seed S]
"""

import argparse
import math
import sys

import numpy as np

from pyrmodel import carrier, receiver, stimulus
from pyrmodel import params as P
from pyrmodel.sync import derotate
from pyrmodel.tables import Tables

PROFILES = ("single", "two_path", "urban6", "weak_lead")
LEVEL = 300.0  # rms per antenna on the 12-bit scale
SLOT_TIME = P.QSYM_PER_SLOT / 4.0 * P.SYMBOL_TIME
CARRIER_HZ = 925e6

# Gear settings compared: (name, kp, ki, acquisition kp, acquisition count)
DESIGNS = (
    ("kp 2, ki 5", 2, 5, 0, 0),
    ("kp 6, ki 13", 6, 13, 0, 0),
    ("kp 2, ki 5, then kp 6, ki 13 after 16", 6, 13, 2, 0),  # integrator kept through the shift
    ("kp 2 for 16, then kp 6, ki 13", 6, 13, 2, 16),
    ("kp 2 for 16, then kp 7, ki 15", 7, 15, 2, 16),
    ("kp 2 for 16, then kp 5, ki 11", 5, 11, 2, 16),
)
RECOMMENDED = 3


# PER-BURST ESTIMATE
def whole_burst_frequency(res, burst, tables):
    """Half-correlation estimate over the whole burst, reconstructed from the sent symbols
    with the LS taps. It bounds what decided symbols could give."""
    L = tables.num_taps
    z = derotate(res.window_samples, res.sync.modulation)
    symbols = burst.symbols
    t0 = tables.training_start
    first_symbol = L - 1
    count = len(symbols) - first_symbol
    half = count // 2
    sums = [0j, 0j]
    for s in range(res.chan.h.shape[0]):
        a, p = divmod(s, 2)
        for j in range(count):
            m = first_symbol + j
            idx = res.sync.mid_start + p + 2 * (m - t0 - L + 1)
            if not 0 <= idx < z.shape[1]:
                continue
            r = sum(res.chan.h[s, k] * symbols[m - k] for k in range(L))
            if j < half:
                sums[0] += z[a, idx] * np.conj(r)
            elif j >= count - half:
                sums[1] += z[a, idx] * np.conj(r)
    step = np.angle(sums[1] * np.conj(sums[0]))
    return step / (2.0 * math.pi * (count - half) * P.SYMBOL_TIME)


def burst_cell(rng, tables, modulation, ebn0, offset, bursts, whole=False):
    cfg = P.ReceiverConfig(antennas=4)
    errors, wide, sent, wrong, steered = [], [], 0, 0, 0
    for k in range(bursts):
        freq = offset if k % 2 == 0 else -offset
        case = stimulus.make_case(rng, tables, modulation, int(rng.integers(P.NUM_TSC)), PROFILES[k % 4], "static",
                                  ebn0, 4, angle=float(rng.uniform(-50.0, 50.0)),
                                  timing=float(rng.uniform(-2.0, 2.0)), freq_hz=freq,
                                  half_sample=int(rng.integers(2)))
        q, _ = stimulus.quantize_iq(case.window.samples, LEVEL, P.IQ_BITS)
        res = receiver.process(q, receiver.job_for_window(case.window), tables, cfg)
        if res.hard_bits is not None and len(res.hard_bits) == len(case.burst.bits):
            wrong += int(np.count_nonzero(res.hard_bits != case.burst.bits))
            sent += len(case.burst.bits)
        if res.chan is None or not res.steers_loops:
            continue
        steered += 1
        errors.append(res.chan.freq_hz - freq)
        if whole:
            res.window_samples = q
            wide.append(whole_burst_frequency(res, case.burst, tables) - freq)
    e = np.array(errors)
    return dict(std=float(e.std()), mean=float(e.mean()), p99=float(np.percentile(np.abs(e), 99)),
                steered=steered / bursts, ber=wrong / max(sent, 1),
                whole=float(np.std(wide)) if wide else math.nan)


# LOOP
def loop_run(truth_hz, sigma_hz, design, rng, bias_hz=0.0):
    """Residual per slot of one carrier. sigma_hz is the spread of each slot's estimate
    (nan: no estimate). An estimate of slot s is applied at the strobe that starts s + 2."""
    _, kp, ki, acq_kp, acq_count = design
    if acq_count == 0 and acq_kp:
        loop = carrier.FrequencyLoop(0, acq_kp, 5)
    else:
        loop = carrier.FrequencyLoop(0, kp, ki, acq_kp, acq_count)
    residual = np.zeros(len(truth_hz))
    pending = {}
    applied = 0
    for s in range(len(truth_hz)):
        if s in pending:
            loop.update(pending.pop(s))
            applied += 1
            if acq_count == 0 and acq_kp and applied == 16:
                loop.kp, loop.ki = kp, ki
        residual[s] = truth_hz[s] - P.nco_to_hz(carrier.signed(loop.word))
        if not math.isnan(sigma_hz[s]):
            pending[s + 2] = P.hz_to_nco(residual[s] + bias_hz + sigma_hz[s] * rng.standard_normal())
    return residual


def scene_sigma(rng, slots, spread):
    """GMSK and 8PSK alternate by slot as in make ber-top, and a GMSK burst below the
    loop quality sends no estimate."""
    sigma = np.where(np.arange(slots) % 2 == 0, spread["gmsk"]["std"], spread["8psk"]["std"])
    drop = (np.arange(slots) % 2 == 0) & (rng.random(slots) > spread["gmsk"]["steered"])
    sigma[drop] = math.nan
    return sigma


def mast(speed_kmh, distance_m, slots):
    v = speed_kmh / 3.6
    doppler = v * CARRIER_HZ / 299_792_458.0
    x = v * (np.arange(slots) - slots / 2) * SLOT_TIME
    return -doppler * x / np.sqrt(x**2 + distance_m**2), doppler * v / distance_m


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=240)
    parser.add_argument("--runs", type=int, default=200)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    tables = Tables()

    print("PER-BURST ESTIMATE (multipath profiles, 4 antennas, model in double precision)")
    spread = {}
    cells = (("gmsk", 6.8, 0.0), ("gmsk", 6.8, 1000.0), ("8psk", 10.0, 0.0), ("8psk", 10.0, 1000.0),
             ("8psk", 14.0, 0.0))
    for modulation, ebn0, offset in cells:
        c = burst_cell(rng, tables, modulation, ebn0, offset, args.bursts, whole=offset == 0.0)
        print(f"  {modulation} {ebn0:4.1f} dB, offset {offset:6.0f} Hz: std {c['std']:6.1f} Hz, mean {c['mean']:+6.1f} Hz, "
              f"99% {c['p99']:6.1f} Hz, steering {100 * c['steered']:5.1f} %, whole burst std {c['whole']:6.1f} Hz",
              flush=True)
        if offset == 0.0 and (modulation, ebn0) in (("gmsk", 6.8), ("8psk", 10.0)):
            spread[modulation] = c

    print("8PSK BER AT 10 dB WITH A STATIC RESIDUAL")
    for residual in (0.0, 25.0, 50.0, 100.0):
        c = burst_cell(rng, tables, "8psk", 10.0, residual, 2 * args.bursts)
        print(f"  {residual:5.0f} Hz: BER {c['ber']:.3e}", flush=True)

    print("LOOP FROM +-1 kHz, rms residual in Hz over the runs, ber-top mix and 8PSK alone")
    marks = (16, 24, 48, 96, 192, 400, 1000)
    slots = 1200
    print("  slots " + " ".join(f"{m:6d}" for m in marks))
    for design in DESIGNS:
        for label, sig in (("mix", lambda: scene_sigma(rng, slots, spread)),
                           ("8psk", lambda: np.full(slots, spread["8psk"]["std"]))):
            runs = np.array([loop_run(np.full(slots, 1000.0 if r % 2 else -1000.0), sig(), design, rng)
                             for r in range(args.runs)])
            rms = np.sqrt(np.mean(runs**2, axis=0))
            cols = " ".join(f"{math.sqrt(np.mean(rms[m - 4 : m + 4] ** 2)):6.1f}" for m in marks)
            print(f"  {cols}  {label:4s} {design[0]}", flush=True)

    print("TRACKING, noise-free, peak residual in Hz after settling")
    rates = (250.0, 500.0, 1000.0, 2000.0)
    print("  ramps " + " ".join(f"{r:6.0f}" for r in rates) + " Hz/s")
    for design in DESIGNS[RECOMMENDED:]:
        peaks = []
        for rate in rates:
            truth = np.concatenate([np.zeros(600), rate * SLOT_TIME * np.arange(2400)])
            r = loop_run(truth, np.zeros(len(truth)), design, rng)
            peaks.append(np.max(np.abs(r[400:])))
        print("        " + " ".join(f"{p:6.1f}" for p in peaks) + f"  {design[0]}")
    for speed, distance in ((160, 10), (250, 20), (350, 50), (350, 20), (350, 10)):
        truth, rate = mast(speed, distance, 6000)
        r = loop_run(truth, np.zeros(len(truth)), DESIGNS[RECOMMENDED], rng)
        print(f"  mast at {distance} m, {speed} km/h: swing {2 * np.max(truth):4.0f} Hz, rate {rate:5.0f} Hz/s, "
              f"peak residual {np.max(np.abs(r[1000:])):5.1f} Hz")
    return 0


if __name__ == "__main__":
    sys.exit(main())
