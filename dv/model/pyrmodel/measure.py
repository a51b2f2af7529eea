"""Figures the tests hold the receiver to: BER, detection, timing and combiner SINR."""

import math
from dataclasses import dataclass

import numpy as np

from . import params as P
from . import pulse, receiver
from .stimulus import GMSK, ROTATION, make_case, steering
from .tables import Tables


# TRUE CHANNELS
def stream_channel(em, nominal, half_sample, mid_start, tables, rx_modulation, antennas, taps):
    """Derotated response of one emitter per stream (2a+p) and symbol tap j.

    Tap j multiplies the emitter's symbol a[m - j] in the stream sample of burst
    symbol m, for the LS placement at mid_start. The frequency offset is ignored.
    """
    first = tables.training_start + tables.num_taps - 1
    theta_rx = ROTATION[rx_modulation]
    theta_em = ROTATION[em.burst.modulation]
    out = np.zeros((2 * antennas, len(taps)), dtype=complex)
    for p in range(2):
        tau = (mid_start + p - nominal) / 2.0 - first - 0.25 * half_sample
        for i, j in enumerate(taps):
            value = np.zeros(antennas, dtype=complex)
            for path in em.paths:
                value += path.gain * steering(path.angle, antennas) * pulse.c0(tau + j - em.timing - path.delay)
            # Own rotation of the emitter against the receiver's derotation.
            phase = theta_em * (first - j) - theta_rx * (mid_start + p) / 2.0
            out[p::2, i] = em.amplitude() * np.exp(1j * (em.phase + phase)) * value
    return out


def covariance_of(channel):
    return channel @ channel.conj().T


def sinr(w, signal_cov, interference_cov):
    num = float(np.real(np.vdot(w, signal_cov @ w)))
    den = float(np.real(np.vdot(w, interference_cov @ w)))
    return num / max(den, 1e-300)


def db(x):
    return 10.0 * math.log10(max(x, 1e-300))


# COMBINER AGAINST WIENER
@dataclass
class CombinerFigure:
    snr_db: float
    bursts: int
    rls_db: float
    wiener_db: float
    train_db: float
    max_sinr_db: float

    @property
    def gap_db(self):
        return self.wiener_db - self.rls_db


def combiner_case(rng, tables, cfg, snr_db, modulation=GMSK, interferer_angle=-40.0, cir_db=0.0):
    """One burst of the two-wave case: desired at 0 deg, interferer at -40 deg."""
    noise_var = 10.0 ** (-snr_db / 10.0)
    esn0 = 2.0 / noise_var
    ebn0 = 10.0 * math.log10(esn0 / (1 if modulation == GMSK else 3))
    tsc = int(rng.integers(P.NUM_TSC))
    case = make_case(
        rng,
        tables,
        modulation,
        tsc,
        "single",
        "static",
        ebn0,
        4,
        angle=0.0,
        timing=rng.uniform(-0.5, 0.5),
        interferers=[
            {"cir_db": cir_db, "angle": interferer_angle, "tsc": (tsc + 1 + int(rng.integers(7))) % 8,
             "timing": rng.uniform(-4.0, 4.0), "modulation": modulation}
        ],
        noise="white",
    )
    case.emitters[0].paths[0].gain *= np.exp(1j * rng.uniform(0, 2 * math.pi))
    res = receiver.process(case.window.samples, receiver.job_for_window(case.window), tables, cfg)
    if res.comb is None or res.sync.tsc != tsc or res.sync.modulation != modulation:
        return None
    taps = range(-6, tables.num_taps + 6)
    args = (case.window.nominal, case.window.half_sample, res.sync.mid_start, tables, res.sync.modulation, 4, taps)
    h_des = stream_channel(case.emitters[0], *args)
    h_int = stream_channel(case.emitters[1], *args)
    r_sig = covariance_of(h_des)
    r_in = covariance_of(h_int) + case.noise_var * np.eye(8)

    # Wiener weights for the receiver's own reference channel.
    L = tables.num_taps
    k0 = list(taps).index(0)
    cross = h_des[:, k0 : k0 + L] @ np.conj(res.comb.h_ref)
    w_wiener = np.linalg.solve(r_sig + r_in, cross)
    chol = np.linalg.cholesky(r_in)
    ci = np.linalg.inv(chol)
    vals, vecs = np.linalg.eigh(ci @ r_sig @ ci.conj().T)
    w_max = ci.conj().T @ vecs[:, -1]
    return (
        sinr(res.comb.weights, r_sig, r_in),
        sinr(w_wiener, r_sig, r_in),
        sinr(res.comb.trace["w_train"], r_sig, r_in),
        sinr(w_max, r_sig, r_in),
    )


def combiner_figure(snr_db, bursts=40, seed=7, tables=None, cfg=None, modulation=GMSK):
    """Mean SINR in dB over a fixed set of bursts, RLS against Wiener."""
    tables = tables or Tables()
    cfg = cfg or P.ReceiverConfig(antennas=4)
    rng = np.random.default_rng(seed)
    rows = []
    tries = 0
    while len(rows) < bursts and tries < 3 * bursts:
        tries += 1
        r = combiner_case(rng, tables, cfg, snr_db, modulation)
        if r is not None:
            rows.append([db(v) for v in r])
    a = np.mean(np.array(rows), axis=0)
    return CombinerFigure(snr_db, len(rows), a[0], a[1], a[2], a[3])


# BER
def ber_8psk_awgn(ebn0_db, labels=None):
    """Bit error rate of Gray 8PSK on AWGN from the phase density, single antenna."""
    labels = np.array([p ^ (p >> 1) for p in range(8)]) if labels is None else np.asarray(labels)
    es = 3.0 * 10.0 ** (ebn0_db / 10.0)
    phi = np.linspace(-math.pi, math.pi, 20001)
    a = math.sqrt(es) * np.cos(phi)
    erfc = np.vectorize(math.erfc)
    dens = (np.exp(-es) / (2 * math.pi)) * (1.0 + math.sqrt(math.pi) * a * np.exp(a**2) * (2.0 - erfc(a)))
    dens = np.where(np.isfinite(dens), dens, 0.0)
    ber = 0.0
    for k in range(8):
        centre = 2 * math.pi * k / 8
        off = np.angle(np.exp(1j * (phi - centre)))
        sel = np.abs(off) < math.pi / 8
        pk = np.trapezoid(np.where(sel, dens, 0.0), phi) if hasattr(np, "trapezoid") else np.trapz(np.where(sel, dens, 0.0), phi)
        ber += pk * bin(int(labels[0]) ^ int(labels[k])).count("1") / 3.0
    return ber


@dataclass
class BerPoint:
    modulation: str
    profile: str
    ebn0_db: float
    bits: int
    errors: int
    bursts: int
    lost: int  # bursts not detected with the right modulation and TSC

    @property
    def ber(self):
        return self.errors / max(self.bits, 1)


def ber_point(ebn0_db, modulation, profile="single", fading="rayleigh", bursts=50, seed=11, tables=None, cfg=None, freq_hz=0.0):
    """Raw BER over bursts; a burst lost in sync counts its bits as half wrong."""
    tables = tables or Tables()
    cfg = cfg or P.ReceiverConfig()
    rng = np.random.default_rng(seed)
    bits = errors = lost = 0
    for i in range(bursts):
        case = make_case(
            rng, tables, modulation, i % P.NUM_TSC, profile, fading, ebn0_db, cfg.antennas,
            timing=rng.uniform(-2.0, 2.0), freq_hz=freq_hz,
        )
        res = receiver.process(case.window.samples, receiver.job_for_window(case.window), tables, cfg)
        n = len(case.burst.bits)
        bits += n
        if res.hard_bits is None or len(res.hard_bits) != n or res.sync.tsc != case.burst.tsc:
            lost += 1
            errors += n // 2
            continue
        errors += int(np.count_nonzero(res.hard_bits != case.burst.bits))
    return BerPoint(modulation, profile, ebn0_db, bits, errors, bursts, lost)


# DETECTION AND TIMING
@dataclass
class DetectionFigure:
    modulation: str
    profile: str
    ebn0_db: float
    bursts: int
    modulation_ok: int
    timing_ok: int
    both_ok: int
    tsc_ok: int
    no_burst: int

    @property
    def rate(self):
        return self.both_ok / max(self.bursts, 1)


def detection_figure(ebn0_db=3.0, modulation=GMSK, profile="single", fading="static", bursts=400, seed=3, tables=None, cfg=None):
    """Modulation detected and timing within half a sample of the strongest path."""
    from . import sync

    tables = tables or Tables()
    cfg = cfg or P.ReceiverConfig()
    rng = np.random.default_rng(seed)
    mod_ok = tim_ok = both = tsc_ok = nob = 0
    for i in range(bursts):
        case = make_case(
            rng, tables, modulation, i % P.NUM_TSC, profile, fading, ebn0_db, cfg.antennas,
            timing=rng.uniform(-8.0, 8.0), half_sample=int(rng.integers(2)),
        )
        s = sync.synchronize(case.window, tables, cfg)
        m = s.modulation == modulation
        t = abs(s.timing - case.truth_timing) <= 0.5
        mod_ok += m
        tim_ok += t
        both += m and t
        tsc_ok += s.tsc == case.burst.tsc
        nob += s.no_burst
    return DetectionFigure(modulation, profile, ebn0_db, bursts, mod_ok, tim_ok, both, tsc_ok, nob)
