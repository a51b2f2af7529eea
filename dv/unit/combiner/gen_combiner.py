#!/usr/bin/env python3
"""Stimulus and expected values for the combiner testbench.

usage: gen_combiner.py CASE OUTDIR, CASE one of two_wave, lambda_low, model, invariants, flow.
"""

import dataclasses
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "chanest"))

from pyrmodel import chanest, combiner, measure, receiver, stimulus, sync  # noqa: E402
from pyrmodel import params as P  # noqa: E402
from pyrmodel import tables as T  # noqa: E402
from pyrmodel.stimulus import GMSK, PSK8, ROTATION  # noqa: E402

import chanest_model  # noqa: E402

SEEDS = {"two_wave": 5201, "model": 5202, "invariants": 5203, "flow": 5204, "lambda_low": 5205}

# SIZES
ZPAD = P.ZPAD
ZLEN = 180
MAX_ANT = 4
STREAMS = 2 * MAX_ANT
MAX_TAPS = 7
COV_ENTRIES = STREAMS * (STREAMS + 1) // 2
WINDOW = 376
NOMINAL = 40
IQ_BITS = 12
CH_SCALE = 8.0  # ChFrac 3 on the 12-bit scale
LAMBDA_ONE = 0
LAMBDA_RESET = 0xFD71
LAMBDA_LOW = 0xE000  # the register's lower end
LOOP_QUALITY = 24

# Bank 1 has its own layout (145 symbols) and its training sequences in another order, so a
# combiner that reads bank 0 for a bank 1 job trains on the wrong sequence.
LAYOUTS = (T.DEFAULT_LAYOUT, (3, 55, 58, 84, 58, 145))
BANK1_ROLL = 3

# TOLERANCES
# A deviation e of the recombined burst from the model's adds e to the noise of the output, so
# mean |e|^2 <= 0.1 sigma^2 costs at most 10 log10(1.1) = 0.41 dB of SINR. The combined channel
# is held to the same energy, because sum_k |dw^H h_k|^2 <= dw^H R_x dw for any weight error dw.
DEV_OF_SIGMA2 = 0.1
DEV_FLOOR = 0.5  # ChW LSB^2, rounding of z and c
# A slicer input closer than this to a decision boundary (unit symbols) may fall on the other
# side in fixed point, after which the recursion follows another trajectory. Bursts with such a
# decision in the model are not held to the model's values.
SLICE_MARGIN = 0.05
STREAM_MARGIN = 0.02  # whitened stream energies closer than this leave the reference stream open

DERO_ONE = 1 << 14
DERO_COS = [int(math.floor(DERO_ONE * math.cos(p * math.pi / 16) + 0.5)) for p in range(32)]
DERO_SIN = [int(math.floor(DERO_ONE * math.sin(p * math.pi / 16) + 0.5)) for p in range(32)]
DERO_STEP = {GMSK: 4, PSK8: 3}
MOD_CODE = {GMSK: 0, PSK8: 1}


# FORMATS
def hexw(value, width):
    return format(int(value) & ((1 << width) - 1), "0{}x".format((width + 3) // 4))


def sat16(x):
    return int(np.clip(np.round(x), -32768, 32767))


def lambda_value(code):
    return 1.0 if code == 0 else code / 65536.0


# TABLES
class Banks:
    def __init__(self):
        base = T.default_midambles()
        self.midambles = (base, np.roll(base, BANK1_ROLL, axis=0))
        self._tables = {}

    def tables(self, bank, taps):
        key = (bank, taps)
        if key not in self._tables:
            self._tables[key] = T.Tables(midambles=self.midambles[bank], layout=LAYOUTS[bank],
                                         num_taps=taps)
        return self._tables[key]

    def words(self, bank):
        return self.tables(bank, 7).midamble_words()


# LOADER
def derotate_int(i, q, w, modulation):
    """The loader's derotation of 12-bit samples to ChW with three fraction bits."""
    phase = (-(np.asarray(w) & 31) * DERO_STEP[modulation]) % 32
    c = np.array(DERO_COS)[phase]
    s = np.array(DERO_SIN)[phase]
    return (i * c - q * s + 1024) >> 11, (i * s + q * c + 1024) >> 11


def load_buffer(q, mid_start, taps, t0, modulation, length=WINDOW):
    """Buffer image [antenna, phase, entry] of one burst, and the window sample of each slot."""
    buf = np.zeros((MAX_ANT, 2, ZLEN), dtype=complex)
    where = np.full((2, ZLEN), -1, dtype=int)
    n = np.arange(ZLEN) - ZPAD
    for p in range(2):
        w = mid_start - 2 * (taps - 1) + 2 * (n - t0) + p
        ok = (w >= 0) & (w < length)
        where[p, ok] = w[ok]
        for a in range(q.shape[0]):
            re = np.real(q[a, w[ok]]).astype(np.int64)
            im = np.imag(q[a, w[ok]]).astype(np.int64)
            di, dq = derotate_int(re, im, w[ok], modulation)
            buf[a, p, ok] = di + 1j * dq
    return buf, where


def model_window(buf, where, modulation):
    """Window whose derotation in the model gives back the buffer exactly."""
    out = np.zeros((MAX_ANT, WINDOW), dtype=complex)
    theta = ROTATION[modulation]
    for p in range(2):
        for e in range(ZLEN):
            w = where[p, e]
            if w >= 0:
                out[:, w] = buf[:, p, e] * np.exp(0.5j * theta * w)
    return out


def stream_matrix(buf):
    """Input vectors x[n] of every entry as streams x entries (stream 2a + p)."""
    return np.array([buf[a, p] for a in range(MAX_ANT) for p in range(2)])


# CHANNEL ESTIMATE
def cov_index(i, j):
    return 8 * i - i * (i - 1) // 2 + (j - i)


def quantize_chan(ch, taps):
    """chan_result_t codes from the model's estimate on the 12-bit scale."""
    h = np.zeros((STREAMS, MAX_TAPS), dtype=complex)
    for s in range(STREAMS):
        for k in range(taps):
            v = ch.h[s, k] * CH_SCALE
            h[s, k] = sat16(v.real) + 1j * sat16(v.imag)
    noise = [int(np.clip(np.round(ch.noise[s] * CH_SCALE**2), 0, 2**32 - 1)) for s in range(STREAMS)]
    # The covariance as sums over the degrees of freedom, mantissas under one exponent.
    dof = P.MIDAMBLE_LEN + 1 - 2 * taps
    sums = {}
    for i in range(STREAMS):
        for j in range(i, STREAMS):
            v = ch.covariance[i, j] * CH_SCALE**2 * dof
            sums[(i, j)] = (int(np.round(v.real)), 0 if i == j else int(np.round(v.imag)))
    exponent, mant = chanest_model.cov_block(sums)
    cov = np.zeros(COV_ENTRIES, dtype=complex)
    for (i, j), (re, im) in mant.items():
        cov[cov_index(i, j)] = re + 1j * im
    return {
        "h": h,
        "noise": noise,
        "cov": cov,
        "cov_exp": exponent,
        "dof": dof,
        "snr": chanest.db_code(ch.snr_db),
        "cir": chanest.db_code(ch.cir_db),
        "freq": int(ch.freq_word),
    }


def floor_chan():
    return {"h": np.zeros((STREAMS, MAX_TAPS), dtype=complex), "noise": [0] * STREAMS,
            "cov": np.zeros(COV_ENTRIES, dtype=complex), "cov_exp": 0, "dof": 1, "snr": -32768, "cir": -32768,
            "freq": 0}


def chan_for_model(ch, codes, taps):
    """The model's estimate with the taps and covariance the combiner is given, in ChW units."""
    cov = np.zeros((STREAMS, STREAMS), dtype=complex)
    for i in range(STREAMS):
        for j in range(i, STREAMS):
            cov[i, j] = codes["cov"][cov_index(i, j)] * 2.0 ** codes["cov_exp"] / codes["dof"]
            cov[j, i] = np.conj(cov[i, j])
    return dataclasses.replace(ch, h=codes["h"][:, :taps].copy(), covariance=cov)


def whitened_margin(h, cov):
    """Relative gap between the two strongest whitened streams."""
    load = combiner.COV_LOADING * float(np.real(np.trace(cov))) / len(cov) + 1e-30
    chol = np.linalg.cholesky(cov + load * np.eye(len(cov)))
    e = np.sort(np.sum(np.abs(np.linalg.solve(chol, h)) ** 2, axis=1))
    return float((e[-1] - e[-2]) / max(e[-1], 1e-30))


# JOBS
def base_job(rng, index, bank, num_taps_code, settings):
    taps = 7 if num_taps_code == 0 else num_taps_code
    buffer = int(rng.integers(0, 2))
    carrier = int(rng.integers(0, 35))
    job = {
        "settings": settings,
        "buffer": buffer,
        "carrier": carrier,
        "frame": int(rng.integers(0, 1 << 22)),
        "slot": 2 * int(rng.integers(0, 4)) + buffer,
        "length": WINDOW,
        "nominal": NOMINAL,
        "half_sample": 0,
        "guard_open": 0,
        "guard_close": WINDOW,
        "timestamp": int(rng.integers(0, 1 << 62, dtype=np.int64)),
        "gain": int(rng.integers(0, 128)),
        "clip_count": 0,
        "power": int(rng.integers(0, 1 << 32, dtype=np.int64)),
        "nco_freq": int(rng.integers(0, 1 << 32, dtype=np.int64)),
        "table_bank": bank,
        "num_taps": num_taps_code,
        "taps": taps,
        "ring": int(rng.integers(0, 4)),
        "settings_changed": int(rng.integers(0, 2)),
        "no_burst": 0,
        "ambiguous": 0,
        "modulation": 0,
        "tsc": int(rng.integers(0, 8)),
        "mid_start": 0,
        "timing": int(rng.integers(-2000, 2000)),
        "peak_energy": int(rng.integers(0, 1 << 40, dtype=np.int64)),
        "region_energy": int(rng.integers(0, 1 << 40, dtype=np.int64)),
        "chan": floor_chan(),
        "buf": np.zeros((MAX_ANT, 2, ZLEN), dtype=complex),
        "clean": 0,
        "check_values": 0,
        "strict": 0,
        "stream_hold": 0,
        "cell": -1,
        "z": np.zeros(ZLEN, dtype=complex),
        "c": np.zeros(MAX_TAPS, dtype=complex),
        "sigma2": 0.0,
        "stream": 0,
        "entries": LAYOUTS[bank][5] + 2 * ZPAD,
        "label": "no-burst",
        "sinr": None,
        "index": index,
    }
    return job


def no_burst_job(rng, index, bank, num_taps_code, settings):
    job = base_job(rng, index, bank, num_taps_code, settings)
    job["no_burst"] = 1
    job["modulation"] = int(rng.integers(0, 2))
    job["mid_start"] = int(rng.integers(0, 512))
    job["check_values"] = 1
    return job


def slice_margin(value, modulation):
    """Distance of a slicer input from the nearest decision boundary, unit symbols."""
    if modulation == GMSK:
        return abs(float(np.real(value)))
    sector = np.angle(value) / (math.pi / 4)
    offset = abs(sector - np.round(sector))
    return float(abs(value) * math.sin((0.5 - offset) * math.pi / 4))


class SliceRecorder:
    """Stands in for the model's slicer for one burst and keeps the smallest margin."""

    def __init__(self):
        self.original = combiner.slice_point
        self.smallest = float("inf")
        self.count = 0

    def __call__(self, value, modulation):
        self.smallest = min(self.smallest, slice_margin(value, modulation))
        self.count += 1
        return self.original(value, modulation)

    def __enter__(self):
        combiner.slice_point = self
        return self

    def __exit__(self, *args):
        combiner.slice_point = self.original


class NoWindow(Exception):
    pass


def saturated(codes):
    parts = codes["h"].ravel()
    return bool(np.any(np.abs(parts.real) >= 32767) or np.any(np.abs(parts.imag) >= 32767))


def burst_job(rng, banks, index, bank, num_taps_code, settings, modulation, level, make, label,
              allow_saturation=False, tries=40):
    """Draw windows from make(tables) until sync finds the burst, then run the model.

    A window whose estimate saturates a tap is drawn again at half the level unless
    allow_saturation is set.
    """
    taps = 7 if num_taps_code == 0 else num_taps_code
    tab = banks.tables(bank, taps)
    cfg = P.ReceiverConfig(antennas=MAX_ANT)
    cfg.glob.forget_lambda = settings[0]
    for _ in range(tries):
        case = make(tab)
        q, clips = stimulus.quantize_iq(case.window.samples, level, IQ_BITS)
        win = stimulus.Window(q, case.window.nominal, case.window.half_sample)
        sres = sync.synchronize(win, tab, cfg)
        if sres.no_burst or sres.tsc != case.burst.tsc or sres.modulation != modulation:
            continue
        ch = chanest.estimate(q, sres, tab, cfg, quantized_pinv=True)
        sres = receiver.placed(sres, ch)
        codes = quantize_chan(ch, taps)
        if saturated(codes) and not allow_saturation:
            level *= 0.5
            continue
        break
    else:
        raise NoWindow("job {}: no usable window in {} draws".format(index, tries))

    job = base_job(rng, index, bank, num_taps_code, settings)
    job["half_sample"] = case.window.half_sample
    job["nominal"] = case.window.nominal
    job["clip_count"] = min(clips, 511)
    job["ambiguous"] = int(sres.ambiguous)
    job["modulation"] = MOD_CODE[sres.modulation]
    job["tsc"] = sres.tsc
    job["mid_start"] = sres.mid_start
    job["timing"] = sres.timing_code
    job["label"] = label
    job["chan"] = codes
    t0 = tab.training_start
    buf, where = load_buffer(q, sres.mid_start, taps, t0, sres.modulation)
    job["buf"] = buf
    job["case"] = case
    job["sres"] = sres
    job["level"] = level
    job["tables"] = tab
    job["clips"] = clips
    job["saturated"] = saturated(codes)
    job["min_gamma"] = job["min_diag"] = float("nan")

    chq = chan_for_model(ch, codes, taps)
    try:
        with SliceRecorder() as slicer:
            comb = combiner.combine(model_window(buf, where, sres.modulation), sres, chq, tab, cfg)
    except np.linalg.LinAlgError:
        # The model has no result where the loading leaves the covariance indefinite. The
        # combiner still runs the job, unchecked.
        job["label"] += " (no model)"
        return job
    z = np.zeros(ZLEN, dtype=complex)
    z[: len(comb.z)] = comb.z
    c = np.zeros(MAX_TAPS, dtype=complex)
    c[:taps] = comb.c
    job["z"] = z
    job["c"] = c
    job["sigma2"] = comb.sigma2
    job["stream"] = comb.stream
    job["entries"] = len(comb.z)
    job["stream_hold"] = int(whitened_margin(chq.h, chq.covariance) > STREAM_MARGIN)
    job["margin"] = slicer.smallest
    job["strict"] = int(slicer.smallest >= SLICE_MARGIN)
    job["check_values"] = int(not job["saturated"])
    job["min_gamma"] = comb.trace["min_gamma"]
    job["min_diag"] = comb.trace["min_diag"]
    job["comb"] = comb
    return job


# TWO-WAVE CASE
def two_wave_sinr(job, snr_db):
    """SINR figures of one two-wave burst and the matrices the testbench needs for its own."""
    case, sres, comb, tab = job["case"], job["sres"], job["comb"], job["tables"]
    level = job["level"]
    taps = tab.num_taps
    span = range(-6, taps + 6)
    args = (case.window.nominal, case.window.half_sample, sres.mid_start, tab, sres.modulation,
            MAX_ANT, span)
    scale = level * CH_SCALE
    h_des = measure.stream_channel(case.emitters[0], *args) * scale
    h_int = measure.stream_channel(case.emitters[1], *args) * scale
    # White noise of the case, plus the rounding to 12 bits and the loader's rounding.
    noise = case.noise_var * scale**2 + CH_SCALE**2 / 6.0 + 1.0 / 6.0
    r_sig = measure.covariance_of(h_des)
    r_in = measure.covariance_of(h_int) + noise * np.eye(STREAMS)
    k0 = list(span).index(0)
    cross = h_des[:, k0 : k0 + taps] @ np.conj(comb.h_ref)
    w_wiener = np.linalg.solve(r_sig + r_in, cross)
    chol = np.linalg.cholesky(r_in)
    ci = np.linalg.inv(chol)
    _, vecs = np.linalg.eigh(ci @ r_sig @ ci.conj().T)
    w_max = ci.conj().T @ vecs[:, -1]

    # SINR against the reference: the output is split into its part along d = h_ref * a and
    # the rest, so for weights w it is |w^H p|^2 / (|h_ref|^2 w^H R w - |w^H p|^2) with
    # p = E[x d*] and R = E[x x^H]. The Wiener weights maximize it, so no loss is negative.
    ref_energy = float(np.sum(np.abs(comb.h_ref) ** 2))
    m_sig = np.outer(cross, np.conj(cross))
    m_rest = ref_energy * (r_sig + r_in) - m_sig

    # z = v x with v = conj(w); the testbench finds v from its z by least squares over the
    # entries, and w^H R w = v^H conj(R) v.
    x = stream_matrix(job["buf"])
    gram = x @ x.conj().T
    g = np.linalg.inv(gram).T @ np.conj(x)
    figures = {
        "snr_db": snr_db,
        "model": measure.db(measure.sinr(comb.weights, m_sig, m_rest)),
        "wiener": measure.db(measure.sinr(w_wiener, m_sig, m_rest)),
        "train": measure.db(measure.sinr(comb.trace["w_train"], m_sig, m_rest)),
        # The loss under the SINR that counts every tap of the desired signal, for reference
        "all_taps": measure.db(measure.sinr(w_wiener, r_sig, r_in))
        - measure.db(measure.sinr(comb.weights, r_sig, r_in)),
        "all_taps_model": measure.db(measure.sinr(comb.weights, r_sig, r_in)),
        "all_taps_max": measure.db(measure.sinr(w_max, r_sig, r_in)),
        "g": g,
        "a_sig": np.conj(m_sig),
        "a_in": np.conj(m_rest),
        "r_sig": r_sig,
    }

    # The testbench's route from z back to the weights, on the model's own rounded z.
    zr = np.round(job["z"].real) + 1j * np.round(job["z"].imag)
    v = g @ zr
    num = float(np.real(np.conj(v) @ figures["a_sig"] @ v))
    den = float(np.real(np.conj(v) @ figures["a_in"] @ v))
    recovered = measure.db(num / den)
    if abs(recovered - figures["model"]) > 0.01:
        raise SystemExit("job {}: weights from the rounded z give {:.3f} dB, the model {:.3f} dB".format(
            job["index"], recovered, figures["model"]))
    figures["recovered"] = recovered
    return figures


def case_two_wave(rng, banks, count, lambda_code=LAMBDA_ONE):
    jobs = []
    settings = (lambda_code, 7, 7, LOOP_QUALITY)
    cells = [(GMSK, 10.0), (GMSK, 20.0), (PSK8, 10.0), (PSK8, 20.0)]
    for cell, (modulation, snr_db) in enumerate(cells):
        noise_var = 10.0 ** (-snr_db / 10.0)
        ebn0 = 10.0 * math.log10((2.0 / noise_var) / stimulus.BITS_PER_SYMBOL[modulation])
        for _ in range(count):

            def make(tab):
                tsc = int(rng.integers(P.NUM_TSC))
                other = (tsc + 1 + int(rng.integers(7))) % 8
                return stimulus.make_case(
                    rng, tab, modulation, tsc, "single", "static", ebn0, MAX_ANT, angle=0.0,
                    timing=rng.uniform(-0.5, 0.5),
                    interferers=[{"cir_db": 0.0, "angle": -40.0, "tsc": other,
                                  "timing": rng.uniform(-4.0, 4.0), "modulation": modulation}],
                    noise="white")

            job = burst_job(rng, banks, len(jobs), 0, int(rng.choice([0, 7])), settings,
                            modulation, 300.0, make, "two-wave {} {:.0f} dB".format(modulation, snr_db))
            job["cell"] = cell
            job["clean"] = 1
            job["sinr"] = two_wave_sinr(job, snr_db)
            jobs.append(job)
    return jobs


# MULTIPATH AGAINST THE MODEL
def case_model(rng, banks, count):
    jobs = []
    profiles = ("single", "two_path", "urban6", "weak_lead")
    groups = [(LAMBDA_RESET, 5, 7, LOOP_QUALITY), (LAMBDA_ONE, 0, 3, 100),
              (LAMBDA_RESET, 1, 6, LOOP_QUALITY), (LAMBDA_ONE, 4, 2, LOOP_QUALITY)]
    per_group = max(1, count // len(groups))
    for settings in groups:
        for k in range(per_group):
            for attempt in range(8):
                bank = k % 2
                code = settings[1 + bank]
                modulation = GMSK if rng.integers(0, 2) == 0 else PSK8
                # Sync places short windows badly on long channels, so they get short profiles.
                taps = 7 if code == 0 else code
                short = ("single", "two_path", "weak_lead")
                allowed = profiles[:1] if taps == 1 else profiles if taps > 2 else short
                profile = allowed[int(rng.integers(len(allowed)))]
                fading = "rayleigh" if rng.integers(0, 3) == 0 else "static"
                freq = float(rng.choice([0.0, 0.0, 150.0, -200.0, 1000.0, -1000.0]))
                ebn0 = rng.uniform(8.0, 20.0) if modulation == GMSK else rng.uniform(14.0, 28.0)
                level = float(rng.uniform(150.0, 600.0))
                interferers = []
                if rng.integers(0, 4) == 0:
                    interferers = [{"cir_db": float(rng.uniform(3.0, 12.0)),
                                    "angle": float(rng.uniform(-60, 60)),
                                    "tsc": int(rng.integers(8)), "timing": float(rng.uniform(-3, 3)),
                                    "modulation": modulation}]
                tsc = int(rng.integers(8))
                timing = float(rng.uniform(-3.0, 3.0))
                half = int(rng.integers(0, 2))
                angle = float(rng.uniform(-50, 50))

                def make(tab, modulation=modulation, tsc=tsc, profile=profile, fading=fading, ebn0=ebn0,
                         angle=angle, timing=timing, freq=freq, interferers=interferers, half=half):
                    if interferers and interferers[0]["tsc"] == tsc:
                        interferers[0]["tsc"] = (tsc + 1) % 8
                    return stimulus.make_case(rng, tab, modulation, tsc, profile, fading, ebn0, MAX_ANT,
                                              angle=angle, timing=timing, freq_hz=freq,
                                              interferers=interferers, half_sample=half)

                label = "{} {} {} {:+.0f} Hz Eb/N0 {:.1f} L={}{}".format(
                    profile, fading, modulation, freq, ebn0, code, " +int" if interferers else "")
                try:
                    jobs.append(burst_job(rng, banks, len(jobs), bank, code, settings, modulation,
                                          level, make, label, tries=12))
                    break
                except NoWindow:
                    continue
            else:
                raise SystemExit("no usable window for job {}".format(len(jobs)))
        jobs.append(no_burst_job(rng, len(jobs), 1, settings[2], settings))
    return jobs


# INVARIANTS
def case_invariants(rng, banks, count):
    jobs = []
    lambdas = (LAMBDA_ONE, LAMBDA_RESET, 0xE666, 0xC000)
    kinds = ("strong", "weak", "dead", "clean", "normal")
    for code in lambdas:
        settings = (code, 7, 4, LOOP_QUALITY)
        for k in range(count):
            kind = kinds[k % len(kinds)]
            bank = k % 2
            taps_code = settings[1 + bank]
            modulation = PSK8 if k % 3 else GMSK
            profile = ("single", "urban6", "two_path")[k % 3]
            ebn0 = {"strong": 20.0, "weak": 20.0, "dead": 18.0, "clean": 45.0, "normal": 12.0}[kind]
            level = {"strong": 1400.0, "weak": 3.0, "dead": 400.0, "clean": 500.0, "normal": 400.0}[kind]
            tsc = int(rng.integers(8))

            def make(tab, modulation=modulation, tsc=tsc, profile=profile, ebn0=ebn0, kind=kind):
                case = stimulus.make_case(rng, tab, modulation, tsc, profile, "static", ebn0, MAX_ANT,
                                          angle=float(rng.uniform(-30, 30)),
                                          timing=float(rng.uniform(-2, 2)))
                if kind == "dead":
                    case.window.samples[int(rng.integers(MAX_ANT))] = 0.0
                return case

            label = "{} lambda {:.4f} {} {}".format(kind, lambda_value(code), modulation, profile)
            job = burst_job(rng, banks, len(jobs), bank, taps_code, settings, modulation, level, make,
                            label, allow_saturation=True)
            # Values are compared only where the model itself is a fair reference: with a short
            # memory the trajectory rests on the last few updates, and the invariants are the test.
            job["check_values"] = int(code in (LAMBDA_ONE, LAMBDA_RESET) and job["check_values"])
            job["clean"] = 1
            jobs.append(job)
    return jobs


# FLOW
def case_flow(rng, banks, count):
    jobs = []
    settings = (LAMBDA_RESET, 0, 5, LOOP_QUALITY)
    for k in range(count):
        bank = int(rng.integers(0, 2)) if k >= 8 else 0
        code = settings[1 + bank]
        if k >= 8 and rng.integers(0, 4) == 0:
            jobs.append(no_burst_job(rng, len(jobs), bank, code, settings))
            continue
        # The first eight are the stage's worst case, 8PSK with seven taps, run without backpressure.
        modulation = PSK8 if (k < 8 or rng.integers(0, 2)) else GMSK
        profile = "two_path" if k % 2 else "single"
        tsc = int(rng.integers(8))
        ebn0 = 22.0 if modulation == PSK8 else 14.0

        def make(tab, modulation=modulation, tsc=tsc, profile=profile, ebn0=ebn0):
            return stimulus.make_case(rng, tab, modulation, tsc, profile, "static", ebn0, MAX_ANT,
                                      angle=float(rng.uniform(-40, 40)),
                                      timing=float(rng.uniform(-2, 2)))

        job = burst_job(rng, banks, len(jobs), bank, code, settings, modulation, 450.0, make,
                        "flow {} {} L={}".format(modulation, profile, code))
        job["clean"] = int(k < 8)
        jobs.append(job)
    return jobs


# FILES
def job_line(job):
    s = job["settings"]
    low_quality = 1 if job["no_burst"] or job["chan"]["snr"] < 16 * s[3] else 0
    fields = [
        hexw(s[0], 16), hexw(s[1], 3), hexw(s[2], 3), hexw(s[3], 8),
        hexw(job["buffer"], 1), hexw(job["carrier"], 6), hexw(job["frame"], 22), hexw(job["slot"], 3),
        hexw(job["length"], 9), hexw(job["nominal"], 9), hexw(job["half_sample"], 1),
        hexw(job["guard_open"], 9), hexw(job["guard_close"], 9), hexw(job["timestamp"], 64),
        hexw(job["gain"], 7), hexw(job["clip_count"], 9), hexw(job["power"], 32),
        hexw(job["nco_freq"], 32), hexw(job["table_bank"], 1), hexw(job["num_taps"], 3),
        hexw(job["ring"], 2), hexw(job["settings_changed"], 1),
        hexw(job["no_burst"], 1), hexw(job["ambiguous"], 1), hexw(job["modulation"], 1),
        hexw(job["tsc"], 3), hexw(job["mid_start"], 9), hexw(job["timing"], 16),
        hexw(job["peak_energy"], 40), hexw(job["region_energy"], 40),
        hexw(job["chan"]["snr"], 16), hexw(job["chan"]["cir"], 16), hexw(job["chan"]["freq"], 32),
        hexw(job["clean"], 1), hexw(job["check_values"], 1), hexw(job["strict"], 1),
        hexw(job["stream_hold"], 1), hexw(job["cell"] & 0xF, 4), hexw(low_quality, 1),
    ]
    return " ".join(fields)


def chan_line(job):
    ch = job["chan"]
    fields = []
    for s in range(STREAMS):
        for k in range(MAX_TAPS):
            fields += [hexw(ch["h"][s, k].real, 16), hexw(ch["h"][s, k].imag, 16)]
    fields += [hexw(n, 32) for n in ch["noise"]]
    for e in range(COV_ENTRIES):
        fields += [hexw(ch["cov"][e].real, 16), hexw(ch["cov"][e].imag, 16)]
    fields.append(hexw(ch["cov_exp"], 5))
    return " ".join(fields)


def buffer_lines(job):
    """Words in the loader's order: entry 0 phase 0, entry 0 phase 1, entry 1 phase 0 and so on."""
    lines = []
    buf = job["buf"]
    for e in range(ZLEN):
        for p in range(2):
            word = 0
            for a in reversed(range(MAX_ANT)):
                v = buf[a, p, e]
                word = (word << 32) | (int(hexw(v.imag, 16), 16) << 16) | int(hexw(v.real, 16), 16)
            lines.append(format(word, "032x"))
    return lines


def expect_line(job):
    fields = ["{:d} {:d} {:.9e}".format(job["entries"], job["stream"], job["sigma2"])]
    fields += ["{:.6f} {:.6f}".format(v.real, v.imag) for v in job["c"]]
    fields += ["{:.6f} {:.6f}".format(v.real, v.imag) for v in job["z"]]
    return " ".join(fields)


def sinr_lines(job):
    f = job["sinr"]
    lines = ["{:d} {:.6f} {:.6f} {:.6f} {:.6f}".format(job["cell"], f["wiener"], f["model"], f["train"],
                                                          f["all_taps"])]
    for name in ("a_sig", "a_in"):
        lines.append(" ".join("{:.9e} {:.9e}".format(v.real, v.imag) for v in f[name].ravel()))
    for s in range(STREAMS):
        lines.append(" ".join("{:.9e} {:.9e}".format(v.real, v.imag) for v in f["g"][s]))
    return lines


def self_check(job):
    """The scoreboard's tolerances on the model's own rounded output must leave room."""
    if not job["check_values"] or job["no_burst"]:
        return 0.0
    z = job["z"][ZPAD : job["entries"] - ZPAD]
    zr = np.round(z.real) + 1j * np.round(z.imag)
    dev = float(np.mean(np.abs(zr - z) ** 2))
    limit = DEV_OF_SIGMA2 * job["sigma2"] + DEV_FLOOR
    if dev > 0.5 * limit:
        raise SystemExit("job {}: rounding alone uses {:.3f} of the z tolerance".format(
            job["index"], dev / limit))
    return dev / limit


def write_case(outdir, mode, jobs, banks):
    with open(os.path.join(outdir, "meta.txt"), "w") as f:
        f.write("{} {} {:.6f} {:.6f}\n".format(len(jobs), SINR_MODES.get(mode, 0),
                                             DEV_OF_SIGMA2, DEV_FLOOR))
    with open(os.path.join(outdir, "tables.txt"), "w") as f:
        for b in range(2):
            f.write(" ".join(hexw(w, 26) for w in banks.words(b)) + "\n")
        for b in range(2):
            f.write(" ".join(hexw(v, 8) for v in LAYOUTS[b]) + "\n")
    with open(os.path.join(outdir, "jobs.txt"), "w") as f:
        f.write("\n".join(job_line(j) for j in jobs) + "\n")
    with open(os.path.join(outdir, "chan.txt"), "w") as f:
        f.write("\n".join(chan_line(j) for j in jobs) + "\n")
    with open(os.path.join(outdir, "buffer.hex"), "w") as f:
        for j in jobs:
            f.write("\n".join(buffer_lines(j)) + "\n")
    with open(os.path.join(outdir, "expect.txt"), "w") as f:
        f.write("\n".join(expect_line(j) for j in jobs) + "\n")
    if mode in SINR_MODES:
        with open(os.path.join(outdir, "sinr.txt"), "w") as f:
            for j in jobs:
                f.write("\n".join(sinr_lines(j)) + "\n")


def report(mode, jobs):
    bursts = [j for j in jobs if not j["no_burst"]]
    print("{}: {} jobs, {} bursts, {} no-burst".format(mode, len(jobs), len(bursts), len(jobs) - len(bursts)))
    worst = max([self_check(j) for j in jobs] + [0.0])
    print("rounding of the model's z uses at most {:.4f} of the z tolerance".format(worst))
    held = [j for j in bursts if j["check_values"]]
    print("values held to the model: {} bursts, {} of them away from decision boundaries".format(
        len(held), sum(j["strict"] for j in held)))
    for j in bursts:
        print("job {:3d} {:48s} sigma2 {:10.1f} stream {} {} min gamma {:.3e} min diag {:.3e} clips {}".format(
            j["index"], j["label"], j["sigma2"], j["stream"],
            "margin {:.3f}".format(j.get("margin", 0.0)), j["min_gamma"], j["min_diag"], j["clips"]))
    if mode in SINR_MODES:
        for cell in range(4):
            rows = [j["sinr"] for j in jobs if j["cell"] == cell]
            gap = np.array([r["wiener"] - r["model"] for r in rows])
            print("cell {} {} SNR {:.0f} dB: {} bursts, model {:.2f} dB, Wiener {:.2f} dB, gap {:.2f} dB "
                  "(std error {:.2f}), training only {:.2f} dB, all-taps gap {:.2f} dB".format(
                      cell, jobs[[j["cell"] for j in jobs].index(cell)]["label"].split()[1],
                      rows[0]["snr_db"], len(rows), np.mean([r["model"] for r in rows]),
                      np.mean([r["wiener"] for r in rows]), float(np.mean(gap)),
                      float(np.std(gap) / math.sqrt(len(gap))), np.mean([r["train"] for r in rows]),
                      np.mean([r["all_taps"] for r in rows])))


COUNTS = {"two_wave": 48, "model": 64, "invariants": 10, "flow": 100, "lambda_low": 24}
CASES = {"two_wave": case_two_wave, "model": case_model, "invariants": case_invariants,
         "flow": case_flow,
         "lambda_low": lambda rng, banks, count: case_two_wave(rng, banks, count, LAMBDA_LOW)}

# The bench holds the two-wave cells to the Wiener target (1) or, below the reset value of
# lambda where estimation alone loses more than the target, to the model's SINR (2).
SINR_MODES = {"two_wave": 1, "lambda_low": 2}


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in SEEDS:
        raise SystemExit(__doc__)
    mode, outdir = sys.argv[1], sys.argv[2]
    count = int(sys.argv[3]) if len(sys.argv) > 3 else COUNTS[mode]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEEDS[mode])
    banks = Banks()
    jobs = CASES[mode](rng, banks, count)
    write_case(outdir, mode, jobs, banks)
    report(mode, jobs)


if __name__ == "__main__":
    main()
