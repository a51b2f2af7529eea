"""Bursts for the combiner stage and the reference model's combine results."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "chanest"))

from pyrmodel import chanest, combiner, receiver, sync  # noqa: E402
from pyrmodel import params as P  # noqa: E402
from pyrmodel.stimulus import GMSK, PSK8, ROTATION, make_case  # noqa: E402
from pyrmodel.tables import Tables  # noqa: E402

import chanest_model  # noqa: E402

ANTENNAS = 4
STREAMS = 8
ZLEN = P.BURST_SYMBOLS + 2 * P.ZPAD
LEVEL = 1500.0  # rms of a unit-power sample in ch_iq_t steps
LAYOUTS = ((3, 58, 61, 87, 58, 148), (3, 57, 58, 84, 61, 145))
UPDATE_LAG = 2  # the stage's update lag beyond the prefilter span

# modulation, L, Eb/N0 in dB, C/I of the co-channel interferer in dB (None: none), table bank
CASES = (
    (GMSK, 5, 20.0, 0.0, 0),
    (PSK8, 7, 28.0, 6.0, 0),
    (GMSK, 7, 16.0, None, 1),
    (PSK8, 4, 30.0, None, 1),
    (GMSK, 3, 24.0, 3.0, 0),
    (PSK8, 6, 26.0, 10.0, 0),
)


def sat16(x):
    return np.clip(np.round(x), -32767, 32767)


def bits_of(midamble):
    return sum((1 << k) for k, v in enumerate(midamble) if v < 0)


def quantize_channel(ch):
    """chan_result_t as the channel estimator hands it on, and the model's view of it.

    The covariance goes as the sums over the fit's degrees of freedom, in mantissas under
    the job's block exponent."""
    h = sat16(np.real(ch.h)) + 1j * sat16(np.imag(ch.h))
    dof = P.MIDAMBLE_LEN + 1 - 2 * ch.h.shape[1]
    sums = {}
    for i in range(STREAMS):
        for j in range(i, STREAMS):
            v = ch.covariance[i, j] * dof
            sums[(i, j)] = (int(np.round(np.real(v))), 0 if i == j else int(np.round(np.imag(v))))
    exponent, mant = chanest_model.cov_block(sums)
    cov_words = []
    cov = np.zeros((STREAMS, STREAMS), dtype=complex)
    for i in range(STREAMS):
        for j in range(i, STREAMS):
            q = complex(*mant[(i, j)])
            cov_words.append(q)
            cov[i, j] = q * 2.0**exponent / dof
            cov[j, i] = np.conj(cov[i, j])
    noise = np.clip(np.round(np.real(ch.noise)), 0, 2**32 - 1)
    ch.h = h
    ch.covariance = cov
    ch.noise = noise
    return h, (cov_words, exponent), noise


def draw_case(rng, mod, num_taps, ebn0, cir, bank):
    tables = Tables(num_taps=num_taps, layout=LAYOUTS[bank])
    cfg = P.ReceiverConfig(antennas=ANTENNAS)
    assert cfg.comb_update_delay == UPDATE_LAG
    for _ in range(50):
        tsc = int(rng.integers(P.NUM_TSC))
        interferers = []
        if cir is not None:
            interferers = [{"cir_db": cir, "angle": -40.0, "tsc": (tsc + 3) % 8,
                            "timing": float(rng.uniform(-3.0, 3.0)), "modulation": mod}]
        case = make_case(rng, tables, mod, tsc, "single", "static", ebn0, ANTENNAS,
                         angle=float(rng.uniform(-20.0, 20.0)), timing=float(rng.uniform(-0.5, 0.5)),
                         interferers=interferers, noise="white")
        sres = sync.synchronize(case.window, tables, cfg)
        if sres.no_burst or sres.tsc != tsc or sres.modulation != mod:
            continue
        # Derotated samples on the ch_iq_t grid, rotated back for the model's own derotation.
        k = np.arange(case.window.samples.shape[-1])
        rot = np.exp(0.5j * ROTATION[mod] * k)
        zq = sync.derotate(case.window.samples * LEVEL, mod)
        zq = sat16(np.real(zq)) + 1j * sat16(np.imag(zq))
        samples = zq * rot
        ch = chanest.estimate(samples, sres, tables, cfg)
        sres = receiver.placed(sres, ch)
        h, cov_words, noise = quantize_channel(ch)
        res = combiner.combine(samples, sres, ch, tables, cfg)
        return tables, sres, zq, h, cov_words, noise, res, ch
    raise RuntimeError("no detectable burst")


def buffer_words(zq, mid_start, tables):
    """Loader words, entry e and phase p of every antenna, zero outside the window."""
    L = tables.num_taps
    t0 = tables.training_start
    words = []
    for p in range(2):
        for e in range(ZLEN):
            n = e - P.ZPAD
            w = mid_start - 2 * (L - 1) + 2 * (n - t0) + p
            row = []
            for a in range(ANTENNAS):
                v = zq[a, w] if 0 <= w < zq.shape[-1] else 0j
                row.append((int(np.real(v)), int(np.imag(v))))
            words.append((p, e, row))
    return words


def db_code(x):
    return int(np.round(10.0 * math.log10(max(x, 1e-30)) * 64.0))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("casedir")
    ap.add_argument("--seed", type=int, default=31)
    args = ap.parse_args()
    out = Path(args.casedir)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    midambles = Tables().midambles
    with open(out / "tables.txt", "w") as f:
        for bank in range(2):
            f.write(" ".join(str(v) for v in LAYOUTS[bank]) + "\n")
            f.write(" ".join(str(bits_of(m)) for m in midambles) + "\n")

    jobs = []
    for mod, num_taps, ebn0, cir, bank in CASES:
        jobs.append(("burst",) + draw_case(rng, mod, num_taps, ebn0, cir, bank) + (mod, bank))
        if len(jobs) == 3:
            jobs.append(("noburst",))

    with open(out / "jobs.txt", "w") as f:
        f.write(f"{len(jobs)}\n")
        for job in jobs:
            gain = int(rng.integers(0, 40))
            if job[0] == "noburst":
                f.write(f"1 0 0 0 0 {gain} 0 0 0\n")
                continue
            _, tables, sres, zq, h, cov_words, noise, res, ch, mod, bank = job
            L = tables.num_taps
            f.write(f"0 {int(mod == PSK8)} {sres.tsc} {L % 8} {bank} {gain} "
                    f"{chanest.db_code(ch.snr_db)} {chanest.db_code(ch.cir_db)} {int(ch.freq_word)}\n")
            for s in range(STREAMS):
                f.write(" ".join(f"{int(np.real(h[s, k]))} {int(np.imag(h[s, k]))}" for k in range(L)) + "\n")
            f.write(" ".join(str(int(v)) for v in noise) + "\n")
            words, exponent = cov_words
            f.write(" ".join(f"{int(np.real(v))} {int(np.imag(v))}" for v in words) + f" {exponent}\n")
            for p, e, row in buffer_words(zq, sres.mid_start, tables):
                f.write(f"{p} {e} " + " ".join(f"{i} {q}" for i, q in row) + "\n")
            # expected values of the reference model
            noise_db = db_code(float(np.mean(noise))) - 5394 - 32 * gain
            f.write(f"{res.stream} {res.sigma2:.6f} {noise_db}\n")
            f.write(" ".join(f"{np.real(v):.6f} {np.imag(v):.6f}" for v in res.c) + "\n")
            # The model's burst ends at N + 16. The stage recombines all ZLen entries, so the
            # entries past it take the model's final weights as well.
            x_all = np.zeros((STREAMS, ZLEN), dtype=complex)
            for p, e, row in buffer_words(zq, sres.mid_start, tables):
                for a, (i, q) in enumerate(row):
                    x_all[2 * a + p, e] = i + 1j * q
            z_all = res.weights.conj() @ x_all
            assert np.allclose(z_all[: len(res.z)], res.z)
            for v in z_all:
                f.write(f"{np.real(v):.6f} {np.imag(v):.6f}\n")
            print(f"job {mod} L={L} bank={bank} stream={res.stream} sigma2={res.sigma2:.1f} "
                  f"updates={res.trace['updates']} min_gamma={res.trace['min_gamma']:.3g}")


if __name__ == "__main__":
    main()
