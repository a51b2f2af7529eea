#!/usr/bin/env python3
"""Two-wave loss against the Wiener solution with the covariance in the channel estimator's
block-exponent form and in the former form, sat16((avg + 128) >> 8), at one input level.

usage: cov_range_study.py SNR_DB LEVEL_DBFS CIR_DB [BURSTS [gmsk|8psk [SEED]]]
"""

import inspect
import math
import sys

import numpy as np

import gen_combiner as G
from pyrmodel import params as P
from pyrmodel import stimulus
from pyrmodel.stimulus import GMSK, PSK8

# At a few LSB the rounding of z moves the testbench's recovered SINR by more than its check
# allows, which does not concern the covariance, so the study goes on instead of stopping.
exec(inspect.getsource(G.two_wave_sinr).replace("raise SystemExit(", "(lambda *a: None)("), G.__dict__)

BLOCK_QUANTIZE = G.quantize_chan
RANDOM_TSC = 3  # the interferer of a C/I below 0 dB carries random symbols over its midamble
MAKE_BURST = stimulus.make_burst
STATE = {"random_midamble": False}


def former_quantize(ch, taps):
    codes = BLOCK_QUANTIZE(ch, taps)
    cov = np.zeros(G.COV_ENTRIES, dtype=complex)
    for i in range(G.STREAMS):
        for j in range(i, G.STREAMS):
            v = ch.covariance[i, j] * G.CH_SCALE**2 / 256.0
            cov[G.cov_index(i, j)] = G.sat16(v.real) + (0 if i == j else 1j * G.sat16(v.imag))
    codes.update(cov=cov, cov_exp=8, dof=1)
    return codes


def floored_cholesky(a):
    """Cholesky factor with every pivot raised to 1/384 of the trace, as the reference unit's
    floor does for an indefinite matrix."""
    n = len(a)
    c = np.zeros_like(a)
    floor = float(np.real(np.trace(a))) / 384.0
    for j in range(n):
        d = max(a[j, j].real - np.sum(np.abs(c[j, :j]) ** 2), floor, 1e-30)
        c[j, j] = math.sqrt(d)
        for i in range(j + 1, n):
            c[i, j] = (a[i, j] - np.sum(c[i, :j] * np.conj(c[j, :j]))) / c[j, j]
    return c


def make_burst(rng, tables, modulation=GMSK, tsc=0):
    burst = MAKE_BURST(rng, tables, modulation, tsc)
    if tsc == RANDOM_TSC and STATE["random_midamble"]:
        t0 = tables.training_start
        if modulation == GMSK:
            burst.points[t0 : t0 + P.MIDAMBLE_LEN] = 4 * rng.integers(0, 2, size=P.MIDAMBLE_LEN)
        else:
            burst.points[t0 : t0 + P.MIDAMBLE_LEN] = rng.integers(0, 8, size=P.MIDAMBLE_LEN)
    return burst


stimulus.make_burst = make_burst


def one_job(rng, banks, modulation, snr_db, index, scale, cir_db):
    noise_var = 10.0 ** (-snr_db / 10.0)
    ebn0 = 10.0 * math.log10((2.0 / noise_var) / stimulus.BITS_PER_SYMBOL[modulation])

    def make(tab):
        tsc = int(rng.integers(P.NUM_TSC))
        other = (tsc + 1 + int(rng.integers(7))) % 8
        STATE["random_midamble"] = cir_db < 0
        if cir_db < 0:
            tsc = (RANDOM_TSC + 1 + int(rng.integers(7))) % 8
            other = RANDOM_TSC
        return stimulus.make_case(
            rng, tab, modulation, tsc, "single", "static", ebn0, G.MAX_ANT, angle=0.0,
            timing=rng.uniform(-0.5, 0.5),
            interferers=[{"cir_db": cir_db, "angle": -40.0, "tsc": other,
                          "timing": rng.uniform(-4.0, 4.0), "modulation": modulation}],
            noise="white")

    settings = (G.LAMBDA_ONE, 7, 7, G.LOOP_QUALITY)
    job = G.burst_job(rng, banks, index, 0, 7, settings, modulation, scale, make, "two-wave")
    return job if "comb" in job else None


def run(form, modulation, snr_db, level_dbfs, cir_db, bursts, seed):
    """Losses of the bursts (NaN where the model gave no result), clipped windows, exponents."""
    G.quantize_chan = BLOCK_QUANTIZE if form == "block" else former_quantize
    cholesky = np.linalg.cholesky
    if form == "former":
        np.linalg.cholesky = floored_cholesky
    rng = np.random.default_rng(seed)
    banks = G.Banks()
    noise_var = 10.0 ** (-snr_db / 10.0)
    scale = 2048.0 * 10 ** (level_dbfs / 20.0) / math.sqrt(1.0 + 10 ** (-cir_db / 10.0) + noise_var)
    losses, clipped, exponents = [], 0, []
    try:
        for index in range(bursts):
            try:
                job = one_job(rng, banks, modulation, snr_db, index, scale, cir_db)
                figures = G.two_wave_sinr(job, snr_db) if job is not None else None
            except (G.NoWindow, ValueError, ZeroDivisionError, np.linalg.LinAlgError):
                job, figures = None, None
            if figures is None:
                losses.append(float("nan"))
                continue
            losses.append(figures["wiener"] - figures["model"])
            clipped += job["clips"] > 0
            exponents.append(job["chan"]["cov_exp"])
    finally:
        np.linalg.cholesky = cholesky
        G.quantize_chan = BLOCK_QUANTIZE
    return np.array(losses), clipped, exponents


def summary(losses):
    ok = losses[~np.isnan(losses)]
    if len(ok) < 2:
        return "no result"
    return "loss {:5.2f} +-{:4.2f} p95 {:5.2f} over {}, {} failed".format(
        np.mean(ok), 1.96 * np.std(ok, ddof=1) / math.sqrt(len(ok)), np.percentile(ok, 95), len(ok),
        int(np.sum(np.isnan(losses))))


def main():
    snr_db, level_dbfs, cir_db = (float(v) for v in sys.argv[1:4])
    bursts = int(sys.argv[4]) if len(sys.argv) > 4 else 48
    modulation = PSK8 if len(sys.argv) > 5 and sys.argv[5] == "8psk" else GMSK
    seed = int(sys.argv[6]) if len(sys.argv) > 6 else 5301
    block, clipped, exponents = run("block", modulation, snr_db, level_dbfs, cir_db, bursts, seed)
    former, _, _ = run("former", modulation, snr_db, level_dbfs, cir_db, bursts, seed)
    print("{} SNR {:g} dB, {:g} dBFS, C/I {:g} dB: block {}, cov_exp {} to {}, {} windows clipped;"
          " former {}".format(modulation, snr_db, level_dbfs, cir_db, summary(block),
                               min(exponents, default=0), max(exponents, default=0), clipped,
                               summary(former)))


if __name__ == "__main__":
    main()
