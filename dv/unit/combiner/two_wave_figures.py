#!/usr/bin/env python3
"""Two-wave figures of the combiner model: SNR sweep, beam pattern and array gain.

usage: two_wave_figures.py [BURSTS [SEED [LAMBDA]]], LAMBDA as the register code (0 is 1.0)
"""

import math
import sys

import numpy as np

import gen_combiner as G
from pyrmodel import measure, stimulus
from pyrmodel import params as P
from pyrmodel.stimulus import GMSK, PSK8

SNRS = (0.0, 5.0, 10.0, 15.0, 20.0, 25.0, 30.0)
ANGLES = (-90, -70, -60, -50, -45, -40, -35, -30, -20, -10, 0, 10, 20, 30, 45, 60, 90)
PATTERN_SNR = 20.0


def two_wave_job(rng, banks, modulation, snr_db, index, lambda_code):
    noise_var = 10.0 ** (-snr_db / 10.0)
    ebn0 = 10.0 * math.log10((2.0 / noise_var) / stimulus.BITS_PER_SYMBOL[modulation])

    def make(tab):
        tsc = int(rng.integers(P.NUM_TSC))
        other = (tsc + 1 + int(rng.integers(7))) % 8
        return stimulus.make_case(
            rng, tab, modulation, tsc, "single", "static", ebn0, G.MAX_ANT, angle=0.0,
            timing=rng.uniform(-0.5, 0.5),
            interferers=[{"cir_db": 0.0, "angle": -40.0, "tsc": other,
                          "timing": rng.uniform(-4.0, 4.0), "modulation": modulation}],
            noise="white")

    settings = (lambda_code, 7, 7, G.LOOP_QUALITY)
    job = G.burst_job(rng, banks, index, 0, int(rng.choice([0, 7])), settings, modulation, 300.0,
                      make, "two-wave")
    if "comb" not in job:
        return None
    job["sinr"] = G.two_wave_sinr(job, snr_db)
    return job


def desired_response(job):
    case, sres, tab = job["case"], job["sres"], job["tables"]
    span = range(-6, tab.num_taps + 6)
    h = measure.stream_channel(case.emitters[0], case.window.nominal, case.window.half_sample,
                               sres.mid_start, tab, sres.modulation, G.MAX_ANT, span)
    return h * job["level"] * G.CH_SCALE


def pattern(weights, h_des, angle):
    """Output energy of the desired signal's response arriving from angle instead of 0 deg."""
    steer = stimulus.steering(angle, G.MAX_ANT) / stimulus.steering(0.0, G.MAX_ANT)
    h = h_des * np.repeat(steer, 2)[:, None]
    return float(np.sum(np.abs(np.conj(weights) @ h) ** 2))


def one_element_snr(r_sig, noise):
    """Best SNR of antenna 0 alone (its two T/2 streams) without the interferer."""
    return float(np.max(np.linalg.eigvalsh(r_sig[:2, :2]))) / noise


def interval(values):
    v = np.asarray(values)
    return float(np.mean(v)), float(1.96 * np.std(v, ddof=1) / math.sqrt(len(v)))


def main():
    bursts = int(sys.argv[1]) if len(sys.argv) > 1 else 64
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 5301
    lambda_code = int(sys.argv[3], 0) if len(sys.argv) > 3 else G.LAMBDA_ONE
    rng = np.random.default_rng(seed)
    banks = G.Banks()

    print("SNR sweep, lambda code {:04x}, {} bursts a point".format(lambda_code, bursts))
    print("modulation SNR bursts missed model_dB wiener_dB loss_dB ci_dB p95_dB train_dB")
    gains = []
    patterns = {a: [] for a in ANGLES}
    for modulation in (GMSK, PSK8):
        for snr_db in SNRS:
            rows, missed = [], 0
            for index in range(bursts):
                try:
                    job = two_wave_job(rng, banks, modulation, snr_db, index, lambda_code)
                except G.NoWindow:
                    job = None
                if job is None:
                    missed += 1
                    continue
                f = job["sinr"]
                rows.append((f["model"], f["wiener"], f["wiener"] - f["model"], f["train"]))
                if snr_db in (10.0, 20.0):
                    scale = job["level"] * G.CH_SCALE
                    noise = job["case"].noise_var * scale**2 + G.CH_SCALE**2 / 6.0 + 1.0 / 6.0
                    single = measure.db(one_element_snr(f["r_sig"], noise))
                    gains.append((modulation, snr_db, f["all_taps_model"] - single,
                                  f["all_taps_model"] + f["all_taps"] - single,
                                  f["all_taps_max"] - single))
                if modulation == GMSK and snr_db == PATTERN_SNR:
                    h_des = desired_response(job)
                    w = job["comb"].weights
                    ref = pattern(w, h_des, 0.0)
                    for a in ANGLES:
                        patterns[a].append(pattern(w, h_des, a) / ref)
            r = np.array(rows)
            loss, ci = interval(r[:, 2])
            print("{} {:4.0f} {:4d} {:3d} {:7.2f} {:7.2f} {:6.2f} {:5.2f} {:6.2f} {:7.2f}".format(
                modulation, snr_db, len(rows), missed, np.mean(r[:, 0]), np.mean(r[:, 1]), loss, ci,
                np.percentile(r[:, 2], 95), np.mean(r[:, 3])))

    print()
    print("Beam pattern, GMSK at {:.0f} dB, final weights, mean over bursts, dB against 0 deg".format(
        PATTERN_SNR))
    for a in ANGLES:
        print("{:4d} {:7.1f}".format(a, measure.db(float(np.mean(patterns[a])))))

    print()
    print("Gain over one element alone without the interferer (the reference documents: 6 dB),")
    print("every tap of the desired signal counted as signal")
    print("modulation SNR bursts model_dB ci_dB wiener_dB largest_dB")
    for modulation in (GMSK, PSK8):
        for snr_db in (10.0, 20.0):
            g = np.array([x[2:] for x in gains if x[0] == modulation and x[1] == snr_db])
            m, ci = interval(g[:, 0])
            print("{} {:4.0f} {:4d} {:6.2f} {:5.2f} {:6.2f} {:6.2f}".format(
                modulation, snr_db, len(g), m, ci, np.mean(g[:, 1]), np.mean(g[:, 2])))


if __name__ == "__main__":
    main()
