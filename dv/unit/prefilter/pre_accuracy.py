#!/usr/bin/env python3
"""Accuracy of the bit-accurate solver against double precision, by SNR (the table in the unit's
document). usage: pre_accuracy.py [CHANNELS]"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

import gen_prefilter as G  # noqa: E402
import pre_model as M  # noqa: E402

SNRS = (0, 6, 12, 20, 30, 40, None)  # None: no noise, the floor of 2^-16 holds


def precursor_mse(f, cd, s2):
    """Error power of y' against the filter's own shortened channel: precursors and noise."""
    h = np.zeros((M.FF_TAPS, M.FF_TAPS), dtype=complex)
    for p in range(1, M.FF_TAPS):
        for k in range(M.MAX_TAPS):
            if p + k < M.FF_TAPS:
                h[p + k, p] = cd[k]
    r = h @ h.conj().T + s2 * np.eye(M.FF_TAPS)
    return float(np.real(f.conj() @ r @ f))


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 4000
    rng = np.random.default_rng(99)
    profiles = list(G.PROFILES) + ["random", "faint_lead"]
    rows = {}
    for trial in range(count):
        profile = profiles[trial % len(profiles)]
        taps = M.MAX_TAPS if trial % 3 else int(rng.integers(1, M.MAX_TAPS + 1))
        level = G.NOMINAL_RMS * 10.0 ** (rng.uniform(-20.0, 6.0) / 20.0)
        c = G.channel(rng, profile, taps, level)
        snr = SNRS[trial % len(SNRS)]
        sigma2 = G.noise_power(c, snr) if snr is not None else 0
        for left in (False, True):
            cd = M.direction_taps(c, taps, left)
            fx = M.solve_direction(cd, sigma2)
            d = M.design_double(cd, sigma2)
            cdc = np.array([complex(i, q) for i, q in cd])
            power = sum(i * i + q * q for i, q in cd)
            s2 = max(sigma2, power >> M.S2_FLOOR_SHIFT, 1)
            f = np.array([complex(*v) for v in fx["fq"]]) * 2.0 ** (-fx["shift"])
            b = np.array([complex(*v) for v in fx["b"]])
            row = rows.setdefault(snr, {"n": 0, "f": 0.0, "b": 0.0, "s2": 0.0, "lead": 0.0, "loss": 0.0,
                                        "outside": 0, "root": 0.0, "lead_b": 0.0, "lead_c": 0.0})
            row["n"] += 1
            row["f"] = max(row["f"], float(np.max(np.abs(f - d["f"])) / np.max(np.abs(d["f"]))))
            row["b"] = max(row["b"], float(np.max(np.abs(b - d["b"]))))
            row["s2"] = max(row["s2"], (abs(fx["sigma2"] - d["sigma2"]) - 2) / max(d["sigma2"], 1.0))
            if G.schur_stable(d["b"]) != 2:
                row["lead"] = max(row["lead"], abs(M.lead_energy(b) - M.lead_energy(d["b"])))
            loss = precursor_mse(f, cdc, s2) / precursor_mse(d["f"], cdc, s2) - 1.0
            row["loss"] = max(row["loss"], loss)
            root = M.max_root(d["b"])
            row["outside"] += root > 1.0
            row["root"] = max(row["root"], root)
            row["lead_b"] += M.lead_energy(d["b"])
            row["lead_c"] += M.lead_energy(cdc)
    print("snr  dirs  f_err    b_err  s2_err   lead_err loss     outside root  lead_b lead_c")
    for snr in SNRS:
        r = rows[snr]
        name = "none" if snr is None else str(snr)
        print(f"{name:>4} {r['n']:5d}  {r['f']:.1e}  {r['b']:5.2f}  {max(r['s2'], 0):.1e}  {r['lead']:.1e}  "
              f"{r['loss']:.1e}  {100.0 * r['outside'] / r['n']:5.1f}%  {r['root']:.2f}  "
              f"{r['lead_b'] / r['n']:.3f}  {r['lead_c'] / r['n']:.3f}")


if __name__ == "__main__":
    main()
