"""Bursts, tables and expected results for the channel estimator testbench."""

import math
import sys
from pathlib import Path

import numpy as np

import chanest_model as M

# BURST AND WINDOW
BURST_SYMBOLS = 148
TRAIN_START = 61
WIN_PRE = 20  # window sample 2 * WIN_PRE is burst symbol 0 at zero delay
WINDOW_SAMPLES = 376
BUFFER = 512
FULL_SCALE = 2047
SYMBOL_RATE = 1625000.0 / 6.0
NCO_HZ = 400e3 / 2.0**32  # Hz per NCO word step
ROTATION = (math.pi / 2, 3 * math.pi / 8)
LOOP_QUALITY = 40  # 10 dB in 1/4 dB
NOBURST_RATIO = 11
FREQ_LOW_SNR_DB = 3.0
CIR_SNR_DB = 30.0
CIR_INTERFERER_DB = 10.0
CIR_BOUND_DB = 4.0  # one burst against the true C/(I+N), about four standard deviations
CIR_MEAN_BOUND_DB = 0.75  # mean of 16 bursts

# LINEARIZED GMSK PULSE
BT = 0.3
PULSE_SPAN = 4  # symbols of the frequency pulse
GRID = 64  # points per symbol


def laurent_c0():
    """Main Laurent pulse of BT 0.3 GMSK on GRID points per symbol, support 0 .. PULSE_SPAN + 1."""
    t = np.arange(0, PULSE_SPAN * GRID + 1) / GRID - PULSE_SPAN / 2
    scale = 2 * math.pi * BT / math.sqrt(math.log(2))
    q_func = np.vectorize(lambda x: 0.5 * math.erfc(x / math.sqrt(2)))
    g = q_func(scale * (t - 0.5)) - q_func(scale * (t + 0.5))
    q = np.concatenate([[0.0], np.cumsum(0.5 * (g[1:] + g[:-1]))])
    q *= 0.5 / q[-1]

    def s_func(index):
        out = np.zeros(len(index))
        rise = (index >= 0) & (index <= PULSE_SPAN * GRID)
        fall = (index > PULSE_SPAN * GRID) & (index <= 2 * PULSE_SPAN * GRID)
        out[rise] = np.sin(math.pi * q[index[rise]])
        out[fall] = np.cos(math.pi * q[index[fall] - PULSE_SPAN * GRID])
        return out

    index = np.arange(0, (PULSE_SPAN + 1) * GRID + 1)
    c0 = np.ones(len(index))
    for i in range(PULSE_SPAN):
        c0 *= s_func(index + i * GRID)
    c0 /= math.sqrt(np.sum(c0**2) / GRID)
    return c0


C0 = laurent_c0()
C0_CENTRE = (PULSE_SPAN + 1) / 2


def pulse(tau):
    """Pulse value at tau symbols from its centre, linear interpolation on the grid."""
    x = (np.asarray(tau, dtype=float) + C0_CENTRE) * GRID
    inside = (x >= 0) & (x <= len(C0) - 1)
    xc = np.clip(x, 0, len(C0) - 1)
    lo = np.floor(xc).astype(int)
    hi = np.minimum(lo + 1, len(C0) - 1)
    frac = xc - lo
    return np.where(inside, C0[lo] * (1 - frac) + C0[hi] * frac, 0.0)


# TABLES
def make_midambles(rng):
    """Eight 26-symbol training sequences: a 16-symbol core with 5-symbol cyclic extensions.

    Each core is the best of many random draws by its periodic autocorrelation sidelobes.
    """
    words = []
    for _ in range(8):
        best, best_side = None, None
        for _ in range(400):
            core = rng.integers(0, 2, 16)
            signs = 1 - 2 * core
            side = max(abs(int(np.dot(signs, np.roll(signs, k)))) for k in range(1, 16))
            if best_side is None or side < best_side:
                best, best_side = core, side
        bits = np.concatenate([best[11:], best, best[:5]])
        words.append(int(sum(int(b) << k for k, b in enumerate(bits))))
    return words


def pinv_table(word, taps):
    """Q1.15 pseudo-inverse, taps x (27 - taps), rounded and saturated."""
    train = np.array([1 - 2 * ((word >> b) & 1) for b in range(26)], dtype=float)
    n_obs = 27 - taps
    a = np.array([[train[taps - 1 + n - k] for k in range(taps)] for n in range(n_obs)])
    p = np.linalg.solve(a.T @ a, a.T)
    return np.clip(np.floor(p * 32768 + 0.5), -32768, 32767).astype(np.int64)


class Tables:
    def __init__(self, rng):
        self.midambles = [make_midambles(rng), make_midambles(rng)]
        self.full = {}
        for bank in range(2):
            for tsc in range(8):
                for taps in range(1, 8):
                    self.full[(bank, tsc, taps)] = pinv_table(self.midambles[bank][tsc], taps)

    def image(self, taps):
        """The 4096-entry pseudo-inverse memory with both banks holding the tables of one L."""
        mem = np.zeros(4096, dtype=np.int64)
        for bank in range(2):
            for tsc in range(8):
                p = self.full[(bank, tsc, taps)]
                for k in range(taps):
                    for n in range(27 - taps):
                        mem[(bank << 11) | (tsc << 8) | (k << 5) | n] = p[k, n]
        return mem


# BURST GENERATOR
def burst_window(rng, num_ant, modulation, word, paths, snr_db, freq_hz, level, interferer=None):
    """Window samples (antennas x 512, 12-bit I and Q) of one burst and its composite channels."""
    train = np.array([1 - 2 * ((word >> b) & 1) for b in range(26)], dtype=float)
    if modulation == 0:
        symbols = (1 - 2 * rng.integers(0, 2, BURST_SYMBOLS)).astype(complex)
    else:
        symbols = np.exp(2j * math.pi * rng.integers(0, 8, BURST_SYMBOLS) / 8)
    symbols[TRAIN_START : TRAIN_START + 26] = train
    k = np.arange(BURST_SYMBOLS)
    rotated = symbols * np.exp(1j * ROTATION[modulation] * k)

    w = np.arange(BUFFER)
    t_sym = (w - 2 * WIN_PRE) / 2.0  # burst symbol time of each window sample
    out_i = np.zeros((num_ant, BUFFER), dtype=np.int64)
    out_q = np.zeros((num_ant, BUFFER), dtype=np.int64)
    for a in range(num_ant):
        clean = np.zeros(BUFFER, dtype=complex)
        for delay, gain in paths[a]:
            tau = t_sym[:, None] - delay - k[None, :]
            clean += (pulse(tau) * rotated[None, :]).sum(axis=1) * gain
        power = np.mean(np.abs(clean[2 * WIN_PRE : 2 * (WIN_PRE + BURST_SYMBOLS)]) ** 2)
        sig = clean * np.exp(2j * math.pi * freq_hz * t_sym / SYMBOL_RATE)
        if interferer is not None:
            isyms, ipaths, cir_db = interferer
            irot = isyms * np.exp(1j * ROTATION[0] * k)
            ic = np.zeros(BUFFER, dtype=complex)
            for delay, gain in ipaths[a]:
                tau = t_sym[:, None] - delay - k[None, :]
                ic += (pulse(tau) * irot[None, :]).sum(axis=1) * gain
            ipower = np.mean(np.abs(ic[2 * WIN_PRE : 2 * (WIN_PRE + BURST_SYMBOLS)]) ** 2)
            if ipower > 0:
                sig += ic * math.sqrt(power / ipower * 10 ** (-cir_db / 10))
        noise_var = power * 10 ** (-snr_db / 10) if power > 0 else 1.0
        sig += math.sqrt(noise_var / 2) * (rng.standard_normal(BUFFER) + 1j * rng.standard_normal(BUFFER))
        scale = level / math.sqrt(power + noise_var)
        out_i[a] = np.clip(np.floor(sig.real * scale + 0.5), -2048, 2047)
        out_q[a] = np.clip(np.floor(sig.imag * scale + 0.5), -2048, 2047)
    return out_i, out_q


def random_paths(rng, num_ant, spread, weak_lead):
    """Per antenna list of (delay in symbols, complex gain); antennas share the delays."""
    count = int(rng.integers(1, 5)) if spread > 0 else 1
    delays = np.sort(rng.uniform(0, spread, count)) if count > 1 else np.array([rng.uniform(0, 0.5)])
    delays[0] = 0.0 if spread > 0 else delays[0]
    powers = np.exp(-delays / max(spread, 1.0))
    if weak_lead and count > 1:
        powers[0] *= 0.1
        powers[1] = max(powers[1], 1.0)
    powers /= powers.sum()
    paths = []
    for _ in range(num_ant):
        gains = np.sqrt(powers / 2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        paths.append(list(zip(delays, gains)))
    return paths


def place(paths, taps):
    """Window sample of training symbol 0 at the first tap for the placement that captures the
    most channel energy in L taps at T/2. Sync reports it 2 (L - 1) samples later, at symbol L - 1."""
    base = 2 * WIN_PRE + 2 * TRAIN_START
    best, best_energy = base, -1.0
    for offset in range(-8, 16):
        tau0 = offset / 2.0
        energy = 0.0
        for ant in paths:
            for p in range(2):
                tau = tau0 + p / 2.0 + np.arange(taps)
                c = sum(gain * pulse(tau - delay) for delay, gain in ant)
                energy += float(np.sum(np.abs(c) ** 2))
        if energy > best_energy:
            best, best_energy = base + offset, energy
    return best


# PLACEMENT SEARCH
# Our own vectorized form of the search, used to build the search cases and to check the
# model's choice. Positions are window samples of training symbol L - 1 at the first tap, as
# sync reports them.
COS = np.array(M.ROT_COS, dtype=np.int64)
SIN = np.array(M.ROT_SIN, dtype=np.int64)


def offset_residuals(window_i, window_q, first, count, modulation, taps, word, table, num_ant):
    """Q(x) for x = first .. first + count - 1: the exact residual energy of the L-tap fit to
    the derotated samples x + 2n, summed over antennas, and how many residual parts saturated."""
    n_obs = 27 - taps
    addr = ((first + np.arange(count))[:, None] + 2 * np.arange(n_obs)[None, :]) & M.ADDR_MASK
    phase = (-(addr * M.ROT_STEP[modulation])) & 31
    c, s = COS[phase], SIN[phase]
    pinv = np.asarray(table, dtype=np.int64)[:taps, :n_obs]
    train = [1 - 2 * ((word >> b) & 1) for b in range(M.MIDAMBLE_LEN)]
    basis = np.array([[train[taps - 1 + n - k] for k in range(taps)] for n in range(n_obs)], dtype=np.int64)
    total = np.zeros(count, dtype=np.int64)
    saturated = 0
    for a in range(num_ant):
        wi = np.asarray(window_i[a], dtype=np.int64)[addr]
        wq = np.asarray(window_q[a], dtype=np.int64)[addr]
        for z in ((wi * c - wq * s + 1024) >> 11, (wi * s + wq * c + 1024) >> 11):
            h = np.clip((z @ pinv.T + (1 << (M.PINV_SHIFT - 1))) >> M.PINV_SHIFT, M.CH_MIN, M.CH_MAX)
            d = z - h @ basis.T
            saturated += int(np.count_nonzero((d > M.CH_MAX) | (d < M.CH_MIN)))
            e = np.clip(d, M.CH_MIN, M.CH_MAX)
            total += np.sum(e * e, axis=1)
    return total, saturated


class Search:
    """Residual energies of one window around a position, for any candidate range in it."""

    def __init__(self, window_i, window_q, centre, reach, modulation, taps, word, table, num_ant):
        self.first = centre - reach
        self.q, self.saturated = offset_residuals(window_i, window_q, self.first, 2 * reach + 1, modulation,
                                                  taps, word, table, num_ant)

    def residuals(self, start, count):
        """R(c) = Q(c) + Q(c + 1) for the candidates start .. start + count - 1."""
        q = self.q[start - self.first : start - self.first + count + 1]
        if start < self.first or len(q) != count + 1:
            raise ValueError("candidate range outside the searched span")
        return q[:-1] + q[1:]

    def choice(self, start, count):
        return 0 if count == 1 else int(np.argmin(self.residuals(start, count)))


# JOBS
class Job:
    pass


def new_job(rng, index, kind, num_taps):
    job = Job()
    job.index = index
    job.kind = kind
    job.carrier = int(rng.integers(0, 35))
    job.buffer = int(rng.integers(0, 2))
    job.frame = int(rng.integers(0, 1 << 22))
    job.slot = int(rng.integers(0, 8))
    job.bank = int(rng.integers(0, 2))
    job.num_taps = num_taps
    job.modulation = int(rng.integers(0, 2))
    job.tsc = int(rng.integers(0, 8))
    job.no_burst = 0
    job.ambiguous = 0
    job.timing = int(rng.integers(-2000, 2000))
    job.peak = int(rng.integers(0, 1 << 40))
    job.region_energy = int(rng.integers(0, 1 << 40))
    job.found_empty = 0
    job.desc_fill = int(rng.integers(0, 1 << 62))
    job.freq_true = None
    job.freq_low = None
    job.cir_true = None
    job.starts = 0
    job.choice = 0
    job.residuals = None
    return job


def make_job(rng, tables, num_ant, index, kind, freq_hz, num_taps, edge=None):
    job = new_job(rng, index, kind, num_taps)
    taps = M.taps_used(job.num_taps)
    word = tables.midambles[job.bank][job.tsc]

    level = float(rng.uniform(200, 900))
    snr = float(rng.uniform(0, 40))
    spread = float(rng.choice([0.0, 1.0, 2.5, 5.0]))
    weak = bool(rng.random() < 0.25)
    freq = float(rng.uniform(-2000, 2000)) if freq_hz is None else freq_hz
    interferer = None
    if kind == "interferer":
        isyms = (1 - 2 * rng.integers(0, 2, BURST_SYMBOLS)).astype(complex)
        interferer = (isyms, random_paths(rng, num_ant, 1.0, False), float(rng.uniform(0, 15)))
    if kind in ("freq", "freqlow"):
        snr, spread, weak, level = 30.0, float(rng.choice([0.0, 1.0])), False, 600.0
        job.modulation = int(index % 2)
        if kind == "freqlow":
            snr = FREQ_LOW_SNR_DB
    if kind in ("clean", "cochannel", "samemid"):
        snr, spread, weak, level, freq = CIR_SNR_DB, float(rng.choice([0.0, 1.0])), False, 600.0, 0.0
        job.modulation = int(index % 2)
        job.cir_true = snr
        if kind == "cochannel":
            isyms = (1 - 2 * rng.integers(0, 2, BURST_SYMBOLS)).astype(complex)
            interferer = (isyms, random_paths(rng, num_ant, 1.0, False), CIR_INTERFERER_DB)
            job.cir_true = -10 * math.log10(10 ** (-CIR_INTERFERER_DB / 10) + 10 ** (-snr / 10))
        if kind == "samemid":
            # An equal-power interferer with the same midamble, aligned within the taps, is fitted
            # into the channel estimate, so C/I reads the SNR as if the channel were clean.
            isyms = (1 - 2 * rng.integers(0, 2, BURST_SYMBOLS)).astype(complex)
            isyms[TRAIN_START : TRAIN_START + 26] = [1 - 2 * ((word >> b) & 1) for b in range(26)]
            job.modulation = 0  # the generator's interferer is GMSK
            job.cir_true = None
            interferer = (isyms, random_paths(rng, num_ant, 0.0, False), 0.0)
    if kind == "strong":
        level, snr = 1900.0, 40.0
    if kind in ("loud", "quiet"):
        # An interferer at or above the burst, from close to full scale down to a few LSB.
        isyms = (1 - 2 * rng.integers(0, 2, BURST_SYMBOLS)).astype(complex)
        cir_db = float(rng.choice([0.0, -6.0]))
        interferer = (isyms, random_paths(rng, num_ant, 1.0, False), cir_db)
        snr = float(rng.uniform(10, 30))
        level = float(rng.uniform(600, 1400)) * 10 ** (cir_db / 20) if kind == "loud" else float(rng.uniform(2, 12))
    if kind == "weak":
        level = float(rng.uniform(3, 20))
    paths = random_paths(rng, num_ant, spread, weak)

    if kind == "zero":
        wi = np.zeros((num_ant, BUFFER), dtype=np.int64)
        wq = np.zeros((num_ant, BUFFER), dtype=np.int64)
        job.mid_start = int(rng.integers(0, BUFFER))
    elif kind in ("noise", "hotnoise"):
        sigma = 300.0 if kind == "noise" else float(2.0 ** rng.uniform(0, 10.5))
        wi = np.clip(np.floor(rng.standard_normal((num_ant, BUFFER)) * sigma + 0.5), -2048, 2047).astype(np.int64)
        wq = np.clip(np.floor(rng.standard_normal((num_ant, BUFFER)) * sigma + 0.5), -2048, 2047).astype(np.int64)
        job.mid_start = int(rng.integers(0, BUFFER))
    elif kind == "full":
        wi = np.where(rng.random((num_ant, BUFFER)) < 0.5, -2048, 2047).astype(np.int64)
        wq = np.where(rng.random((num_ant, BUFFER)) < 0.5, -2048, 2047).astype(np.int64)
        job.mid_start = int(rng.integers(0, BUFFER))
    else:
        wi, wq = burst_window(rng, num_ant, job.modulation, word, paths, snr, freq, level, interferer)
        job.mid_start = place(paths, taps)
        if kind == "misplaced":
            job.mid_start = (job.mid_start + int(rng.integers(-6, 7))) & M.ADDR_MASK
    if kind == "freq":
        job.freq_true = freq
    if kind == "freqlow":
        job.freq_low = freq
    if kind == "nob":
        job.no_burst = 1
    if kind == "amb":
        job.ambiguous = 1
    job.window_i, job.window_q = wi, wq

    if job.no_burst:
        job.result = M.no_burst_result()
    else:
        p = tables.full[(job.bank, job.tsc, taps)]
        job.result = M.estimate(wi, wq, job.mid_start, job.modulation, job.num_taps, word,
                                lambda k, n: p[k, n], num_ant)
        presence_edges(edge, job, num_ant)
        if not M.present(job.peak, job.region_energy, sum(job.result["noise"]), NOBURST_RATIO, num_ant,
                         job.ambiguous):
            job.found_empty = 1
            job.result = M.no_burst_result()
    return job


# SEARCH JOBS
def tie_window(rng, num_ant, word, taps, span):
    """A noiseless GMSK window whose derotated samples are exact: the even window samples carry
    a channel of span < L symbols with taps in multiples of 8, and the odd ones are zero. Every
    start whose L taps hold the channel fits it without residual, so R(c) ties at 0.

    Returns the window and the position of the last start that holds the channel."""
    train = [1 - 2 * ((word >> b) & 1) for b in range(26)]
    symbols = 1 - 2 * rng.integers(0, 2, BURST_SYMBOLS)
    symbols[TRAIN_START : TRAIN_START + 26] = train
    delay = int(rng.integers(-4, 5))
    out_i = np.zeros((num_ant, BUFFER), dtype=np.int64)
    out_q = np.zeros((num_ant, BUFFER), dtype=np.int64)
    for a in range(num_ant):
        taps_i = rng.integers(-12, 13, span)
        taps_q = rng.integers(-12, 13, span)
        taps_i[0] = taps_i[0] or 5
        for m in range(BURST_SYMBOLS + span):
            sym = [int(symbols[m - j]) if 0 <= m - j < BURST_SYMBOLS else 0 for j in range(span)]
            d_i = sum(int(taps_i[j]) * sym[j] for j in range(span))
            d_q = sum(int(taps_q[j]) * sym[j] for j in range(span))
            addr = (2 * WIN_PRE + 2 * (m + delay)) & M.ADDR_MASK
            # Even samples turn by whole quarters, which the derotator undoes exactly.
            turns = (((-(addr * M.ROT_STEP[0])) & 31) // 8) % 4
            for _ in range(turns):
                d_i, d_q = d_q, -d_i
            out_i[a, addr], out_q[a, addr] = d_i, d_q
    return out_i, out_q, 2 * WIN_PRE + 2 * (delay + TRAIN_START + taps - 1)


def saturating_window(rng, num_ant, table, word, taps):
    """Full-scale GMSK samples along the fit's residual rows at one even position, so that the
    residual of that offset saturates, and noise elsewhere."""
    n_obs = 27 - taps
    train = [1 - 2 * ((word >> b) & 1) for b in range(26)]
    basis = np.array([[train[taps - 1 + n - k] for k in range(taps)] for n in range(n_obs)], dtype=float)
    residual = np.eye(n_obs) - basis @ (np.asarray(table, dtype=float)[:taps, :n_obs] / 32768.0)
    rows = np.argsort(-np.abs(residual).sum(axis=1))
    sign_i = np.where(residual[rows[0]] >= 0, 1, -1)
    sign_q = np.where(residual[rows[1]] >= 0, 1, -1)
    out_i = np.clip(np.floor(rng.standard_normal((num_ant, BUFFER)) * 300 + 0.5), -2048, 2047).astype(np.int64)
    out_q = np.clip(np.floor(rng.standard_normal((num_ant, BUFFER)) * 300 + 0.5), -2048, 2047).astype(np.int64)
    position = 2 * int(rng.integers(80, 160))
    for a in range(num_ant):
        for n in range(n_obs):
            addr = (position + 2 * n) & M.ADDR_MASK
            d_i, d_q = 2047 * int(sign_i[n]), 2047 * int(sign_q[n])
            turns = (((-(addr * M.ROT_STEP[0])) & 31) // 8) % 4
            for _ in range(turns):
                d_i, d_q = d_q, -d_i
            out_i[a, addr], out_q[a, addr] = d_i, d_q
    return out_i, out_q, position


def pick_start(rng, search, centre, count, target):
    """First candidate position whose search chooses the target, or the nearest choice."""
    low, high = search.first, search.first + len(search.q) - 1 - count
    options = list(range(max(centre - 2 * count - 4, low), min(centre + 4, high) + 1))
    if target is None:
        return centre - int(rng.integers(0, count))
    choices = {p: search.choice(p, count) for p in options}
    hits = [p for p in options if choices[p] == target]
    if hits:
        return hits[int(rng.integers(len(hits)))]
    best = min(abs(c - target) for c in choices.values())
    near = [p for p in options if abs(choices[p] - target) == best]
    return near[int(rng.integers(len(near)))]


def make_search_job(rng, tables, num_ant, index, kind, num_taps, count, target, edge=None):
    """One job with count candidate starts, placed so that the search lands on target."""
    job = new_job(rng, index, kind, num_taps)
    taps = M.taps_used(num_taps)
    job.starts = count - 1
    word = tables.midambles[job.bank][job.tsc]
    table = tables.full[(job.bank, job.tsc, taps)]
    if kind == "tie":
        job.modulation = 0
        wi, wq, centre = tie_window(rng, num_ant, word, taps, int(rng.integers(1, taps)))
    elif kind == "saturate":
        job.modulation = 0
        wi, wq, centre = saturating_window(rng, num_ant, table, word, taps)
    elif kind in ("zero", "noise", "full"):
        shape = (num_ant, BUFFER)
        if kind == "zero":
            wi, wq = np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64)
        elif kind == "noise":
            wi = np.clip(np.floor(rng.standard_normal(shape) * 300 + 0.5), -2048, 2047).astype(np.int64)
            wq = np.clip(np.floor(rng.standard_normal(shape) * 300 + 0.5), -2048, 2047).astype(np.int64)
        else:
            wi = np.where(rng.random(shape) < 0.5, -2048, 2047).astype(np.int64)
            wq = np.where(rng.random(shape) < 0.5, -2048, 2047).astype(np.int64)
        centre = int(rng.integers(100, 400))
    else:
        level = float(rng.uniform(200, 900))
        snr = float(rng.uniform(10, 40))
        spread = float(rng.choice([0.0, 1.0, 2.5, 5.0]))
        paths = random_paths(rng, num_ant, spread, bool(rng.random() < 0.25))
        freq = float(rng.uniform(-2000, 2000))
        wi, wq = burst_window(rng, num_ant, job.modulation, word, paths, snr, freq, level)
        centre = place(paths, taps) + 2 * (taps - 1)
    search = Search(wi, wq, centre, 24, job.modulation, taps, word, table, num_ant)
    position = pick_start(rng, search, centre, count, target)

    if kind == "wrap":
        # Turn the window so that the fetch runs over the end of the buffer, and where the
        # search allows it, the chosen start too.
        reads = M.fetch_len(num_taps, count - 1)
        offset = centre - position
        turned = []
        for shift in range(BUFFER):
            moved = (position + shift) % BUFFER
            if moved > BUFFER - reads:
                ti, tq = np.roll(wi, shift, axis=1), np.roll(wq, shift, axis=1)
                moved_search = Search(ti, tq, moved + offset, 24, job.modulation, taps, word, table, num_ant)
                over = moved + moved_search.choice(moved, count) >= BUFFER
                turned.append((over, ti, tq, moved, moved_search))
        over_end = [t for t in turned if t[0]] or turned
        _, wi, wq, position, search = over_end[int(rng.integers(len(over_end)))]
    job.window_i, job.window_q = wi, wq
    job.mid_start = (position - 2 * (taps - 1)) & M.ADDR_MASK
    job.search_saturated = search.saturated
    job.target = target

    if kind == "nob":
        job.no_burst = 1
        job.result = M.no_burst_result()
        return job
    job.result = M.estimate_placed(wi, wq, position, job.starts, job.modulation, job.num_taps, word,
                                   lambda k, n: table[k, n], num_ant)
    job.choice = job.result["choice"]
    job.residuals = np.array(job.result["residuals"] if count > 1 else [0], dtype=np.int64)
    if count > 1 and (job.choice != search.choice(position, count) or
                      list(job.residuals) != list(search.residuals(position, count))):
        raise SystemExit("job %d: the model's search differs from the generator's" % index)
    # Bursts are present unless the case puts them on a presence edge or empties them.
    job.peak = 0 if kind == "empty" else (1 << 40) - 1
    if kind != "empty":
        presence_edges(edge, job, num_ant)
    if not M.present(job.peak, job.region_energy, sum(job.result["noise"]), NOBURST_RATIO, num_ant, job.ambiguous):
        job.found_empty = 1
        job.result = M.no_burst_result()
    return job


def search_plan(case, rng):
    """(kind, NUM_TAPS field, candidates, target choice) of the jobs of a search case."""
    def field(taps):
        return int(rng.choice([0, 7])) if taps == 7 else taps

    def aim(count, k):
        # Round robin over the first, the last, an odd and an even candidate
        if count == 1:
            return 0
        pick = ("first", "last", "odd", "even")[k % 4]
        if pick == "odd":
            return int(rng.choice(np.arange(1, count, 2)))
        if pick == "even" and count > 2:
            return int(rng.choice(np.arange(2, count, 2)))
        return 0 if pick in ("first", "even") else count - 1

    plan = []
    if case.startswith("searchbudget"):
        return [("search", field(7), 14, aim(14, k)) for k in range(40)]
    if case.startswith("searchreset"):
        for k in range(60):
            taps = int(rng.integers(1, 8))
            count = int(rng.integers(2, 2 * taps + 1)) if k % 6 else 1
            kind = "nob" if k % 10 == 9 else "search"
            plan.append((kind, field(taps), count, aim(count, k)))
        return plan
    k = 0
    for taps in range(1, 8):
        for count in range(1, 2 * taps + 1):
            plan.append(("search", field(taps), count, aim(count, k)))
            k += 1
    for k in range(10):
        taps = int(rng.integers(2, 8))
        count = int(rng.integers(3, 2 * taps + 1))
        plan.append(("tie", field(taps), count, int(rng.integers(0, min(count, 4)))))
    for k in range(8):
        taps = int(rng.integers(1, 8))
        count = int(rng.integers(1, 2 * taps + 1))
        plan.append(("wrap", field(taps), count, aim(count, k)))
    for k in range(4):
        taps = int(rng.integers(3, 8))
        plan.append(("saturate", field(taps), int(rng.integers(2, 2 * taps + 1)), None))
    for k in range(4):
        taps = int(rng.integers(1, 8))
        plan.append(("nob", field(taps), int(rng.integers(2, 2 * taps + 1)), None))
        plan.append(("empty", field(taps), int(rng.integers(2, 2 * taps + 1)), aim(2 * taps, k)))
    for kind in ("zero", "noise", "full"):
        taps = int(rng.integers(1, 8))
        plan.append((kind, field(taps), int(rng.integers(2, 2 * taps + 1)), None))
    order = rng.permutation(len(plan))
    return [plan[i] for i in order]


def search_summary(case, jobs):
    """Print what the search jobs cover, and stop if a search case misses a kind it must hold."""
    searched = [j for j in jobs if j.starts > 0 and not j.no_burst]
    ties = [j for j in searched if np.count_nonzero(j.residuals == j.residuals.min()) > 1]
    late_ties = [j for j in ties if j.choice > 0]
    wraps = [j for j in jobs if not j.no_burst and
             j.mid_start + 2 * (M.taps_used(j.num_taps) - 1) + M.fetch_len(j.num_taps, j.starts) > BUFFER]
    out_wraps = [j for j in searched if j.mid_start + 2 * (M.taps_used(j.num_taps) - 1) + j.choice >= BUFFER]
    saturated = [j for j in jobs if j.starts > 0 and j.search_saturated > 0]
    empty = [j for j in searched if j.found_empty]
    pairs = {(M.taps_used(j.num_taps), j.starts + 1) for j in jobs}
    hits = sum(1 for j in searched if j.target is not None and j.choice == j.target)
    aimed = sum(1 for j in searched if j.target is not None)
    print("search jobs %d: choice 0 in %d, last in %d, odd %d, even above 0 %d; aimed choices met %d of %d" % (
        len(searched), sum(j.choice == 0 for j in searched), sum(j.choice == j.starts for j in searched),
        sum(j.choice % 2 == 1 for j in searched), sum(j.choice % 2 == 0 and j.choice > 0 for j in searched),
        hits, aimed))
    print("ties %d (%d after the first candidate), fetches over the buffer end %d, chosen starts over it %d, "
          "saturated search residuals in %d jobs, found empty after the search %d, (L, C) pairs %d" % (
              len(ties), len(late_ties), len(wraps), len(out_wraps), len(saturated), len(empty), len(pairs)))
    if case.startswith("search") and not case.startswith(("searchbudget", "searchreset")):
        missing = [name for name, n in (
            ("choice 0", sum(j.choice == 0 for j in searched)),
            ("last choice", sum(j.choice == j.starts for j in searched)),
            ("odd choice", sum(j.choice % 2 == 1 for j in searched)),
            ("even choice above 0", sum(j.choice % 2 == 0 and j.choice > 0 for j in searched)),
            ("tie after the first candidate", len(late_ties)), ("fetch over the buffer end", len(wraps)),
            ("saturated search residual", len(saturated)), ("found empty after a search", len(empty)),
            ("no-burst job with candidates", sum(1 for j in jobs if j.no_burst and j.starts > 0)),
            ("every (L, C) pair", int(len(pairs) == 56))) if n == 0]
        if missing:
            raise SystemExit("search case lacks: " + ", ".join(missing))


def presence_edges(edge, job, num_ant):
    """Best excess window and region energy on either side of one presence test, exactly.

    edge is None or (test, step, spare) from the case's own generator, so that the jobs' other
    draws stay as they were before the presence decision.
    """
    noise_total = sum(job.result["noise"])
    strict, gain = M.strict_shift(num_ant, job.ambiguous), M.PRESENCE_GAIN[num_ant]
    if job.kind in ("freq", "freqlow", "clean", "cochannel", "samemid"):
        # Bursts held to their true offset or C/I are always present.
        job.peak = (1 << 40) - 1
        return
    if edge is None:
        return
    test, step, spare = edge
    if test == "fit":
        # Region test far below, fit test at its threshold
        job.peak = max((NOBURST_RATIO * noise_total) // gain + step, 0)
        job.region_energy = min(((job.peak << strict) // NOBURST_RATIO) + 1 + spare, (1 << 40) - 1)
    elif test == "strict":
        # Fit test far below, region test at its threshold
        job.region_energy = (1 << 24) + spare
        job.peak = max((NOBURST_RATIO * job.region_energy >> strict) + step, 0)
        if job.peak * gain > NOBURST_RATIO * noise_total:
            job.peak = (NOBURST_RATIO * noise_total) // gain


KINDS = ["plain"] * 10 + ["interferer"] * 3 + ["misplaced", "nob", "amb", "weak", "strong"]
EDGE_KINDS = ("plain", "interferer", "misplaced", "amb", "weak", "strong", "noise", "full")


def job_plan(case, num_ant, rng):
    """Kinds, forced frequencies and forced tap counts of the jobs of a case."""
    plan = []
    if case.startswith("freq"):
        # L = 5, then L = 7, at the range edges and at the loop's pull-in, then at low SNR.
        for taps in (5, 7):
            for rep in range(8):
                for f in (1000.0, -1000.0, 5000.0, -5000.0):
                    plan.append(("freq", f, taps))
        for rep in range(4):
            for f in (1000.0, -1000.0):
                plan.append(("freqlow", f, 5))
        return plan
    if case.startswith("budget"):
        return [(str(rng.choice(["plain", "interferer"])), None, None) for _ in range(40)]
    if case.startswith("cir"):
        return [("clean", None, 5), ("cochannel", None, 5)] * 16 + [("samemid", None, 5)] * 8
    if case.startswith("range"):
        kinds = ["loud"] * 16 + ["quiet"] * 10 + ["hotnoise"] * 8 + ["weak"] * 4 + ["strong"] * 2
        return [(str(kind), None, int(rng.choice([0, 1, 5, 7]))) for kind in rng.permutation(kinds)]
    count = 90 if num_ant == 4 else 140
    if case.startswith("reset"):
        count = 60
    plan += [("zero", None, None), ("noise", None, None), ("full", None, None), ("nob", None, None),
             ("nob", None, None)]
    for _ in range(count):
        plan.append((str(rng.choice(KINDS)), None, None))
    return plan


def loop_expect(job, num_ant):
    """1 if a loop estimate must be sent, 0 if not, 2 if the SNR is too close to the limit to say."""
    r = job.result
    if job.no_burst or job.ambiguous or job.found_empty:
        return 0
    limit = 16 * LOOP_QUALITY
    if r["snr"] >= limit + r["snr_tol"] + 0.5:
        return 1
    if r["snr"] < limit - r["snr_tol"] - 0.5:
        return 0
    return 2


def fmt_tol(value):
    return "%d" % (10**9 if math.isinf(value) else int(math.ceil(value)))


def write_case(case, folder):
    # A four-state run uses the stimulus of its two-state case.
    case = case.split("_")[0]
    num_ant = 1 if case.endswith("1") else 4
    seed = {"mon4": 4101, "mon1": 4102, "freq4": 4201, "freq1": 4202, "reset4": 4301, "reset1": 4302,
            "budget4": 4401, "cir1": 4501, "release1": 4601, "range4": 4701, "range1": 4702,
            "search4": 4801, "search1": 4802, "searchreset4": 4811, "searchreset1": 4812,
            "searchbudget4": 4821}[case]
    rng = np.random.default_rng(seed)
    streams = 2 * num_ant

    tables = Tables(rng)
    searching = case.startswith("search")
    plan = search_plan(case, rng) if searching else job_plan(case, num_ant, rng)
    # Presence edges come from a generator of their own, so the other draws stay the same.
    edge_rng = np.random.default_rng(seed + 17)
    jobs = []
    for index, entry in enumerate(plan):
        kind = entry[0]
        edge = None
        if kind in EDGE_KINDS + ("search", "wrap") and edge_rng.random() < 0.15:
            edge = (str(edge_rng.choice(["fit", "fit", "strict"])), int(edge_rng.integers(-1, 2)),
                    int(edge_rng.integers(0, 1 << 20)))
        if searching:
            jobs.append(make_search_job(rng, tables, num_ant, index, kind, entry[1], entry[2], entry[3], edge))
            continue
        _, freq, taps = entry
        if taps is not None:
            num_taps = taps
        elif case.startswith("budget"):
            num_taps = int(rng.choice([0, 7]))
        else:
            num_taps = int(rng.integers(0, 8))
        jobs.append(make_job(rng, tables, num_ant, index, kind, freq, num_taps, edge))

    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "meta.txt", "w") as f:
        f.write("%d %d %d %d\n" % (len(jobs), num_ant, LOOP_QUALITY, NOBURST_RATIO))
    with open(folder / "midambles.hex", "w") as f:
        for bank in range(2):
            for tsc in range(8):
                f.write("%07x\n" % tables.midambles[bank][tsc])
    with open(folder / "pinv.hex", "w") as f:
        for taps in range(1, 8):
            for value in tables.image(taps):
                f.write("%04x\n" % (int(value) & 0xFFFF))
    with open(folder / "windows.hex", "w") as f:
        for job in jobs:
            for addr in range(BUFFER):
                word = 0
                for a in range(num_ant):
                    iq = ((int(job.window_q[a][addr]) & 0xFFF) << 12) | (int(job.window_i[a][addr]) & 0xFFF)
                    word |= iq << (24 * a)
                f.write("%0*x\n" % (6 * num_ant, word))
    with open(folder / "jobs.txt", "w") as f:
        for job in jobs:
            f.write("%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                job.index, job.carrier, job.buffer, job.frame, job.slot, job.bank, job.num_taps,
                job.no_burst, job.ambiguous, job.modulation, job.tsc,
                (job.mid_start + 2 * (M.taps_used(job.num_taps) - 1)) & M.ADDR_MASK, job.timing,
                job.peak, job.region_energy, job.desc_fill, job.starts))
    with open(folder / "expect.txt", "w") as f:
        for job in jobs:
            r = job.result
            truth = 0
            truth_tol = 0
            if job.freq_true is not None:
                truth = int(round(job.freq_true / NCO_HZ))
                truth_tol = int(round(freq_bound(job.freq_true, M.taps_used(job.num_taps)) / NCO_HZ))
            cir_truth = 0
            cir_truth_tol = 0
            if job.cir_true is not None:
                cir_truth = int(round(job.cir_true * 64))
                cir_truth_tol = int(round(CIR_BOUND_DB * 64))
            taps = M.taps_used(job.num_taps)
            f.write("%d %d %d %d %s %d %s %d %s %d %d %d %d %d %d %d\n" % (
                job.index, job.found_empty, loop_expect(job, num_ant),
                int(round(r["snr"])) if r["snr_tol"] else int(r["snr"]), fmt_tol(r["snr_tol"]),
                int(round(r["cir"])) if r["cir_tol"] else int(r["cir"]), fmt_tol(r["cir_tol"]),
                int(round(r["freq"])), fmt_tol(r["freq_tol"]), truth, truth_tol, cir_truth, cir_truth_tol,
                (job.mid_start + 2 * (taps - 1) + job.choice) & M.ADDR_MASK,
                0 if job.no_burst else M.fetch_len(job.num_taps, job.starts),
                0 if job.no_burst else M.search_passes(job.starts)))
            for s in range(M.MAX_STREAMS):
                vals = []
                for k in range(M.MAX_TAPS):
                    vals += [int(r["h_i"][s, k]) if s < streams else 0, int(r["h_q"][s, k]) if s < streams else 0]
                vals.append(int(r["noise"][s]))
                f.write(" ".join(str(v) for v in vals) + "\n")
            f.write(" ".join("%d %d" % c for c in r["cov"]) + "\n")
    with open(folder / "cov_exp.txt", "w") as f:
        for job in jobs:
            f.write("%d\n" % job.result["cov_exp"])
    exps = [job.result["cov_exp"] for job in jobs if not job.no_burst]
    print("covariance exponents %d to %d over %d jobs" % (min(exps), max(exps), len(exps)))
    if searching:
        search_summary(case, jobs)

    # Statistics for the log
    if case.startswith("cir"):
        for kind in ("clean", "cochannel", "samemid"):
            if kind == "samemid":
                reads = [job.result["cir"] / 64 for job in jobs if job.kind == kind]
                print("samemid: model C/I reads %.1f dB mean, %.1f to %.1f dB, true C/I 0 dB, SNR %.0f dB" % (
                    np.mean(reads), min(reads), max(reads), CIR_SNR_DB))
                continue
            errs = [job.result["cir"] / 64 - job.cir_true for job in jobs if job.kind == kind]
            print("%s: model C/I error against C/(I+N) mean %+.2f dB, std %.2f dB, max %.2f dB, bound %.1f dB" % (
                kind, np.mean(errs), np.std(errs), max(abs(e) for e in errs), CIR_BOUND_DB))
            # The testbench holds every burst to the model, so the mean holds for the block too.
            if abs(np.mean(errs)) > CIR_MEAN_BOUND_DB:
                raise SystemExit("%s: mean C/I error %+.2f dB beyond %.2f dB" % (kind, np.mean(errs),
                                                                                CIR_MEAN_BOUND_DB))
    if case.startswith("freq"):
        for taps in (5, 7):
            for f in sorted({job.freq_true for job in jobs if job.freq_true is not None}):
                errs = [job.result["freq"] * NCO_HZ - f for job in jobs
                        if job.freq_true == f and M.taps_used(job.num_taps) == taps]
                print("L = %d, offset %+.0f Hz: model error mean %+.0f Hz, std %.0f Hz, max %.0f Hz, bound %.0f Hz" % (
                    taps, f, np.mean(errs), np.std(errs), max(abs(e) for e in errs), freq_bound(f, taps)))
                # The mean of each cell must lie within the estimator's own spread.
                if abs(np.mean(errs)) > np.std(errs):
                    raise SystemExit("L = %d, offset %+.0f Hz: mean error %+.0f Hz beyond the standard deviation"
                                     % (taps, f, np.mean(errs)))
        for f in sorted({job.freq_low for job in jobs if job.freq_low is not None}):
            errs = [job.result["freq"] * NCO_HZ - f for job in jobs if job.freq_low == f]
            print("SNR %.0f dB, offset %+.0f Hz: model error mean %+.0f Hz, std %.0f Hz (model only)" % (
                FREQ_LOW_SNR_DB, f, np.mean(errs), np.std(errs)))


def freq_bound(freq_hz, taps):
    """Bound on the estimate's error against the true offset, for up to 1 symbol spread."""
    if taps == 5:
        return 0.05 * abs(freq_hz) + 150.0
    return 0.05 * abs(freq_hz) + 200.0

if __name__ == "__main__":
    write_case(sys.argv[1], Path(sys.argv[2]))
