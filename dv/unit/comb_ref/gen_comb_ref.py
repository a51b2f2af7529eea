"""Channel estimates and expected reference channels for tb_comb_ref.

The estimates come from the reference model's estimator on generated windows and
are quantized to the chan_result_t formats. The expected reference channel is the
model's reference_channel(h, cov, "power") on the quantized values, in double
precision. Where the choice of the starting stream or of the strongest tap is
within MARGIN of a tie, every close choice is written as an accepted candidate.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "chanest"))

from pyrmodel import chanest, combiner, sync  # noqa: E402
from pyrmodel import params as P  # noqa: E402
from pyrmodel.stimulus import GMSK, make_case  # noqa: E402
from pyrmodel.tables import Tables  # noqa: E402

import chanest_model  # noqa: E402

STREAMS = 8
MAX_TAPS = 7
COV_ENTRIES = 36
MARGIN = 0.01  # relative gap below which two streams or two taps count as tied


def cov_index(i, j):
    return 8 * i - i * (i - 1) // 2 + (j - i)


def sat16(x):
    return np.clip(np.round(x), -32768, 32767).astype(int)


# ESTIMATES
def estimate(rng, num_taps, snr_db, profile, interferer_db, modulation=GMSK):
    """One channel estimate from the model, or None if sync missed the burst."""
    tables = Tables(num_taps=num_taps)
    cfg = P.ReceiverConfig(antennas=4)
    noise_var = 10.0 ** (-snr_db / 10.0)
    ebn0 = 10.0 * math.log10(2.0 / noise_var / (1 if modulation == GMSK else 3))
    tsc = int(rng.integers(P.NUM_TSC))
    interferers = []
    if interferer_db is not None:
        interferers.append({"cir_db": -interferer_db, "angle": -40.0, "tsc": (tsc + 1 + int(rng.integers(7))) % 8,
                            "timing": rng.uniform(-4.0, 4.0), "modulation": modulation})
    case = make_case(rng, tables, modulation, tsc, profile, "static", ebn0, 4, angle=0.0,
                     timing=rng.uniform(-0.5, 0.5), interferers=interferers, noise="white")
    res = sync.synchronize(case.window, tables, cfg)
    if res.no_burst or res.tsc != tsc:
        return None
    ch = chanest.estimate(case.window.samples, res, tables, cfg)
    return ch.h, ch.covariance


def quantize(h, cov, level):
    """Integer taps and covariance entries with the largest diagonal entry near level.

    The taps are limited to 16 bits, which lowers the level for a strong channel over weak noise.
    """
    hmax = max(float(np.max(np.abs(np.concatenate([h.real.ravel(), h.imag.ravel()])))), 1e-30)
    dmax = max(float(np.max(np.real(np.diag(cov)))), 1e-30)
    g = min(math.sqrt(level * 256.0 / dmax), 32767.0 / hmax)
    hq = np.zeros((STREAMS, MAX_TAPS), dtype=complex)
    hq[:, : h.shape[1]] = sat16(h.real * g) + 1j * sat16(h.imag * g)
    cq = cov * g * g / 256.0
    upper = np.zeros(COV_ENTRIES, dtype=complex)
    for i in range(STREAMS):
        for j in range(i, STREAMS):
            upper[cov_index(i, j)] = sat16(cq[i, j].real) + 1j * sat16(cq[i, j].imag)
    return hq, upper


def quantize_block(h, cov, top):
    """Taps and covariance as the estimator delivers them, at a gain that puts the largest
    diagonal sum near top (1/64 LSB^2): mantissas under the job's block exponent."""
    hmax = max(float(np.max(np.abs(np.concatenate([h.real.ravel(), h.imag.ravel()])))), 1e-30)
    dmax = max(float(np.max(np.real(np.diag(cov)))), 1e-30)
    g = min(math.sqrt(top / dmax), 32767.0 / hmax)
    hq = np.zeros((STREAMS, MAX_TAPS), dtype=complex)
    hq[:, : h.shape[1]] = sat16(h.real * g) + 1j * sat16(h.imag * g)
    avg = {}
    for i in range(STREAMS):
        for j in range(i, STREAMS):
            v = cov[i, j] * g * g
            avg[(i, j)] = (int(math.floor(v.real + 0.5)), 0 if i == j else int(math.floor(v.imag + 0.5)))
    exponent, mant = chanest_model.cov_block(avg)
    upper = np.zeros(COV_ENTRIES, dtype=complex)
    for (i, j), (re, im) in mant.items():
        upper[cov_index(i, j)] = re + 1j * im
    return hq, upper, exponent


def full_cov(upper):
    """Hermitian matrix the unit uses: lower triangle from the upper, real diagonal not below 0."""
    cov = np.zeros((STREAMS, STREAMS), dtype=complex)
    for i in range(STREAMS):
        for j in range(i, STREAMS):
            v = upper[cov_index(i, j)]
            if i == j:
                cov[i, i] = max(v.real, 0.0)
            else:
                cov[i, j] = v
                cov[j, i] = np.conj(v)
    return cov


# EXPECTED
def power_from(hw, h, start, pick_tap):
    """The model's power branch from a given start stream and strongest tap (for near ties)."""
    energy = np.sum(np.abs(h) ** 2, axis=1)
    raw = int(np.argmax(energy))
    ref = hw[start]
    for _ in range(2):
        ref = (hw @ ref.conj()).conj() @ hw
        ref = ref / max(float(np.linalg.norm(ref)), 1e-30)
    k = pick_tap(ref)
    ref = ref * np.exp(-1j * np.angle(ref[k]))
    return ref * math.sqrt(energy[raw] / max(float(np.sum(np.abs(ref) ** 2)), 1e-30))


def close_indices(values):
    top = float(np.max(values))
    if top <= 0.0:
        return [0]
    order = [int(i) for i in np.argsort(-values, kind="stable")]
    return [i for i in order if values[i] >= top * (1.0 - MARGIN)]


def expected(hq, upper, num_taps, exponent):
    """Model result and every candidate allowed by near ties, as (stream, taps) pairs."""
    h = np.zeros((STREAMS, num_taps), dtype=complex)
    h[:, :] = hq[:, :num_taps]
    cov = full_cov(upper) * 2.0**exponent
    ref, stream = combiner.reference_channel(h, cov, "power")
    cands = [(stream, ref)]
    load = combiner.COV_LOADING * float(np.real(np.trace(cov))) / len(cov) + 1e-30
    chol = np.linalg.cholesky(cov + load * np.eye(len(cov)))
    hw = np.linalg.solve(chol, h)
    wen = np.sum(np.abs(hw) ** 2, axis=1)
    for start in close_indices(wen):
        probe = power_from(hw, h, start, lambda r: int(np.argmax(np.abs(r))))
        taps = np.abs(probe)
        for k in close_indices(taps):
            alt = power_from(hw, h, start, lambda r, k=k: k)
            if all(s != start or np.max(np.abs(alt - c)) > 1e-9 for s, c in cands):
                cands.append((start, alt))
    return cands


# CASES
def channel_cases(rng, count, spec):
    out = []
    tries = 0
    while len(out) < count and tries < 20 * count:
        tries += 1
        num_taps = int(rng.choice(spec["taps"]))
        snr = float(rng.choice(spec["snr"]))
        profile = str(rng.choice(spec["profiles"]))
        interferer = spec["interferer"][int(rng.integers(len(spec["interferer"])))]
        est = estimate(rng, num_taps, snr, profile, interferer)
        if est is None:
            continue
        h, cov = est
        level = float(2.0 ** rng.uniform(*spec["level_log2"]))
        if spec.get("block"):
            hq, upper, exponent = quantize_block(h, cov, level)
        else:
            # Mantissas drawn at a level of their own, under any exponent, which the unit ignores.
            hq, upper = quantize(h, cov, level)
            exponent = int(rng.integers(0, 21))
        peak = int(np.max(np.abs(np.concatenate([hq.real.ravel(), hq.imag.ravel()]))))
        out.append((num_taps, hq, upper, exponent,
                    f"{profile} snr {snr:g} int {interferer} L {num_taps} cov {level:.0f} exp {exponent} peak {peak}"))
    return out


def special_cases(rng):
    out = []
    zero_h = np.zeros((STREAMS, MAX_TAPS), dtype=complex)
    zero_c = np.zeros(COV_ENTRIES, dtype=complex)
    out.append((7, zero_h, zero_c, 0, "all zero"))
    out.append((0, zero_h, zero_c, 0, "all zero, L code 0"))
    # Taps without covariance: whitening is the identity.
    h = sat16(rng.normal(size=(STREAMS, MAX_TAPS)) * 3000) + 1j * sat16(rng.normal(size=(STREAMS, MAX_TAPS)) * 3000)
    out.append((5, h, zero_c, 0, "zero covariance"))
    # Covariance without taps.
    est = None
    while est is None:
        est = estimate(rng, 5, 10.0, "single", 0.0)
    hq, upper = quantize(est[0], est[1], 4000.0)
    out.append((5, zero_h, upper, 9, "zero taps"))
    # A covariance that saturated in the estimator, and a strong interferer.
    hq, upper = quantize(est[0], est[1], 1.0e6)
    out.append((5, hq, upper, 20, "saturated covariance"))
    # Full-scale taps and the weakest taps the estimator gives.
    est = None
    while est is None:
        est = estimate(rng, 7, 20.0, "urban6", None)
    hq, upper = quantize(est[0], est[1], 1.0e9)
    out.append((7, hq, upper, 17, "full-scale taps"))
    hq, upper = quantize(est[0], est[1], 1.0)
    out.append((7, hq, upper, 0, "weak taps"))
    # A single non-zero tap part.
    h = np.zeros((STREAMS, MAX_TAPS), dtype=complex)
    h[3, 2] = -32768
    out.append((3, h, upper, 31, "single tap at -32768"))
    return out


SPECS = {
    "twowave": {"taps": [7, 5], "snr": [10.0, 20.0], "profiles": ["single"], "interferer": [0.0],
                "level_log2": (3.0, 14.9)},
    # The two-wave case and multipath as the estimator delivers them, the largest diagonal
    # sum from 1/64 LSB^2 up to a full-scale residual.
    "range": {"taps": [7, 5, 3, 1], "snr": [10.0, 20.0, 30.0], "profiles": ["single", "two_path", "urban6"],
              "interferer": [0.0, 0.0, 6.0, None], "level_log2": (0.0, 35.0), "block": True},
    "multipath": {"taps": [1, 2, 3, 4, 5, 6, 7], "snr": [5.0, 10.0, 20.0, 30.0],
                  "profiles": ["two_path", "urban6", "weak_lead", "single"],
                  "interferer": [None, 0.0, 10.0, -10.0], "level_log2": (2.0, 14.9)},
}

MODES = {
    "main": [("twowave", 40), ("multipath", 60)],
    "reset": [("twowave", 20), ("multipath", 40)],
    "cycles": [("twowave", 10), ("multipath", 10)],
    "range": [("range", 80)],
}


def output_limit(value):
    return complex(min(max(value.real, -32767.0), 32767.0), min(max(value.imag, -32767.0), 32767.0))


def write_cases(path, cases):
    lines = []
    stats = {"candidates": 0, "ties": 0, "indefinite": 0}
    for num_taps, hq, upper, exponent, label in cases:
        taps = MAX_TAPS if num_taps == 0 else num_taps
        h = np.zeros((STREAMS, MAX_TAPS), dtype=complex)
        h[:, :taps] = hq[:, :taps]
        try:
            cands = expected(h, upper, taps, exponent)
        except np.linalg.LinAlgError:
            # The quantized covariance is not definite even with the loading, and the model
            # has no result. The unit must still answer, which is all that is checked.
            cands = []
            stats["indefinite"] += 1
        stats["candidates"] += len(cands)
        stats["ties"] += len(cands) > 1
        fields = [num_taps]
        for s in range(STREAMS):
            for k in range(MAX_TAPS):
                fields += [int(hq[s, k].real), int(hq[s, k].imag)]
        for c in range(COV_ENTRIES):
            fields += [int(upper[c].real), int(upper[c].imag)]
        fields.append(exponent)
        fields.append(len(cands))
        text = " ".join(str(v) for v in fields)
        for stream, ref in cands:
            vals = [stream]
            for k in range(MAX_TAPS):
                # The unit saturates every output part to 16 bits.
                v = output_limit(ref[k]) if k < taps else 0.0
                vals += [f"{v.real:.6f}", f"{v.imag:.6f}"]
            text += " " + " ".join(str(v) for v in vals)
        lines.append(text)
        if cands:
            print(f"{label}: stream {cands[0][0]}, |h_ref| {np.linalg.norm(cands[0][1]):.1f}, candidates {len(cands)}")
        else:
            print(f"{label}: indefinite covariance, no expected value")
    Path(path).write_text(str(len(lines)) + "\n" + "\n".join(lines) + "\n")
    return stats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=sorted(MODES))
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cases = special_cases(rng) if args.mode != "cycles" else []
    for spec, count in MODES[args.mode]:
        cases += channel_cases(rng, count, SPECS[spec])
    order = rng.permutation(len(cases)) if args.mode != "cycles" else np.arange(len(cases))
    cases = [cases[i] for i in order]
    stats = write_cases(Path(args.outdir) / "cases.txt", cases)
    print(f"{len(cases)} cases, {stats['ties']} with near ties, {stats['indefinite']} indefinite")


if __name__ == "__main__":
    main()
