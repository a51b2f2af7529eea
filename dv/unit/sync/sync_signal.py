"""Burst generator for the sync testbench: linearized GMSK pulse, rotations, multipath and noise."""

import math

import numpy as np

# BURST AND WINDOW
BURST_SYMBOLS = 148
NUM_SEARCH_SYMBOLS = 23  # lags 0 to 45, in symbols
TRAINING_START = 61
MIDAMBLE_LEN = 26
WINDOW_LEN = 376
BUFFER_LEN = 512
WIN_PRE = 20  # symbols before the nominal burst start
FULL_SCALE = 2047

# 8 samples per symbol before the receive filter
FINE = 8
DECIM = FINE // 2

# PULSE
BT = 0.3
PULSE_MEMORY = 4


def _q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def laurent_pulse(grid=256):
    """Main Laurent pulse of BT 0.3 GMSK on a grid of points per symbol, peak at t = 0, unit energy."""
    sigma_scale = 2.0 * math.pi * BT / math.sqrt(math.log(2.0))
    fine = np.arange(-PULSE_MEMORY * grid // 2, PULSE_MEMORY * grid // 2 + 1) / grid
    freq = np.array([_q_function(sigma_scale * (t - 0.5)) - _q_function(sigma_scale * (t + 0.5)) for t in fine])
    phase = np.concatenate([[0.0], np.cumsum(0.5 * (freq[1:] + freq[:-1]))]) / grid
    phase *= 0.5 / phase[-1]  # q(t) over [0, L]

    def s_func(u):
        out = np.zeros_like(u)
        rise = (u >= 0) & (u <= PULSE_MEMORY)
        fall = (u > PULSE_MEMORY) & (u <= 2 * PULSE_MEMORY)
        idx_r = np.clip(np.round(u[rise] * grid).astype(int), 0, len(phase) - 1)
        idx_f = np.clip(np.round((u[fall] - PULSE_MEMORY) * grid).astype(int), 0, len(phase) - 1)
        out[rise] = np.sin(math.pi * phase[idx_r])
        out[fall] = np.cos(math.pi * phase[idx_f])
        return out

    t = np.arange(0, (PULSE_MEMORY + 1) * grid + 1) / grid
    c0 = np.ones_like(t)
    for i in range(PULSE_MEMORY):
        c0 *= s_func(t + i)
    c0 /= math.sqrt(np.sum(c0**2) / grid)
    return t - (PULSE_MEMORY + 1) / 2.0, c0


_PULSE_T, _PULSE_V = laurent_pulse()


def pulse(t):
    return np.interp(t, _PULSE_T, _PULSE_V, left=0.0, right=0.0)


def receive_filter(cutoff=0.52, span=8):
    """Windowed-sinc low-pass at FINE samples per symbol, cutoff in symbol rates, unit DC gain."""
    n = np.arange(-span * FINE // 2, span * FINE // 2 + 1)
    x = n / FINE
    h = 2 * cutoff * np.sinc(2 * cutoff * x) * (0.54 + 0.46 * np.cos(2 * math.pi * n / (len(n) - 1)))
    return h / np.sum(h)


RX_FILTER = receive_filter()
RX_DELAY = (len(RX_FILTER) - 1) // 2


def filtered_pulse(t):
    """Pulse after the receive filter, evaluated at t symbols (vectorized)."""
    taps = (np.arange(len(RX_FILTER)) - RX_DELAY) / FINE
    t = np.asarray(t, dtype=float)
    return np.sum(RX_FILTER[None, :] * pulse(t.reshape(-1, 1) - taps[None, :]), axis=1).reshape(t.shape)


# MIDAMBLES
SEARCH_SHIFTS = 14  # symbols of shift that the correlator can see between two sequences
AUTO_MAX = 4  # aperiodic autocorrelation sidelobe
CROSS_MAX = 9  # aperiodic cross-correlation between any two sequences


def _ls_noise_gain(m, taps=7):
    rows = MIDAMBLE_LEN - taps + 1
    a = np.array([[m[taps - 1 + n - k] for k in range(taps)] for n in range(rows)], dtype=float)
    return float(np.trace(np.linalg.inv(a.T @ a)))


def _cross(a, b):
    x = np.correlate(a, b, mode="full")
    return x[MIDAMBLE_LEN - 1 - SEARCH_SHIFTS : MIDAMBLE_LEN + SEARCH_SHIFTS]


def search_midambles(seed, count=8, draws=200000):
    """Random 26-symbol sequences with low aperiodic auto- and cross-correlation.

    Candidates keep every autocorrelation sidelobe up to SEARCH_SHIFTS within AUTO_MAX,
    and the better half by 7-tap LS noise gain stays in the pool. Sets are then drawn
    greedily in random order until eight sequences have all cross-correlations within
    CROSS_MAX.
    """
    rng = np.random.default_rng(seed)
    codes = 1 - 2 * rng.integers(0, 2, (draws, MIDAMBLE_LEN))
    side = np.zeros(draws, dtype=int)
    for k in range(1, SEARCH_SHIFTS + 1):
        side = np.maximum(side, np.abs(np.sum(codes[:, : MIDAMBLE_LEN - k] * codes[:, k:], axis=1)))
    pool = codes[side <= AUTO_MAX][:4000]
    gain = np.array([_ls_noise_gain(p) for p in pool])
    pool = pool[gain <= np.median(gain)]
    for _ in range(200):
        chosen = []
        for i in rng.permutation(len(pool)):
            cand = pool[i]
            if all(np.max(np.abs(_cross(cand, c))) <= CROSS_MAX for c in chosen):
                chosen.append(cand)
                if len(chosen) == count:
                    return np.array(chosen, dtype=int)
    raise RuntimeError("no midamble set found")


def midamble_word(symbols):
    return sum(1 << k for k, s in enumerate(symbols) if s < 0)


def word_symbols(word):
    return np.array([1 - 2 * ((word >> k) & 1) for k in range(MIDAMBLE_LEN)], dtype=int)


# The project's own eight midambles, as software loads them by default
PROJECT_WORDS = (0x33EB73E, 0x1123D12, 0x3944F94, 0x05C245C, 0x1608D60, 0x3ECA3EC, 0x2E25EE2, 0x262FA62)
FAR_LAGS = 14  # lags from the peak where the far excess starts
FAR_RESPONSE_MAX = 0.20  # the ambiguity limit's set property, of the peak lag energy


def project_midambles():
    return np.array([word_symbols(w) for w in PROJECT_WORDS])


def far_response(code, offsets=16):
    """Largest lag energy 7 symbols or more from the peak, against the peak, for a noise-free
    burst that carries the midamble alone, through the pulse and the receive filter, at
    timing offsets over one sample."""
    code = np.asarray(code, dtype=float)
    margin = 2 * NUM_SEARCH_SYMBOLS
    samples = np.arange(-2 * margin, 2 * (MIDAMBLE_LEN + margin))
    lags = np.arange(-2 * margin, 2 * margin + 1)
    taken = lags[:, None] - samples[0] + 2 * np.arange(MIDAMBLE_LEN)[None, :]
    worst = 0.0
    for k in range(offsets):
        delay = 0.5 * k / offsets
        shape = filtered_pulse(samples[:, None] / 2.0 - np.arange(MIDAMBLE_LEN)[None, :] - delay)
        energy = ((shape @ code)[taken] @ code) ** 2
        peak = int(np.argmax(energy))
        far = np.abs(lags - lags[peak]) >= FAR_LAGS
        worst = max(worst, float(energy[far].max() / energy[peak]))
    return worst


def random_midambles(seed, count=8):
    """Uniformly random sequences, kept where the far response meets the sync unit's set
    property and no two are equal or opposite."""
    rng = np.random.default_rng(seed)
    chosen = []
    while len(chosen) < count:
        code = 1 - 2 * rng.integers(0, 2, MIDAMBLE_LEN)
        if far_response(code) > FAR_RESPONSE_MAX:
            continue
        if all(abs(int(np.dot(code, c))) < MIDAMBLE_LEN for c in chosen):
            chosen.append(code)
    return np.array(chosen, dtype=int)


# CHANNEL PROFILES
# The team's profiles: delays in symbols, powers in dB, arrival angles in degrees
# against the burst's direction. Each burst draws its own tap phases and direction,
# and the taps stay fixed over the burst.
PROFILES = {
    "single": ((0.0,), (0.0,), (0.0,)),
    "two_path": ((0.0, 2.6), (0.0, -3.0), (0.0, 8.0)),
    "urban6": ((0.0, 0.8, 1.7, 2.6, 3.8, 5.0), (-3.0, 0.0, -2.0, -6.0, -8.0, -10.0), (0.0, 4.0, -6.0, 9.0, -12.0, 15.0)),
    "weak_lead": ((0.0, 1.2, 2.9), (-10.0, 0.0, -4.0), (0.0, -3.0, 5.0)),
    "late5": ((0.0, 5.0), (-10.0, 0.0), (0.0, 6.0)),
}


def steering(angle_deg, antennas):
    """Half-wavelength uniform linear array."""
    return np.exp(-1j * math.pi * np.arange(antennas) * math.sin(math.radians(angle_deg)))


def draw_channel(rng, profile, antennas):
    delays, powers, angles = PROFILES[profile]
    amp = 10.0 ** (np.asarray(powers) / 20.0)
    amp /= math.sqrt(np.sum(amp**2))
    phase = rng.uniform(0, 2 * math.pi, len(delays))
    direction = rng.uniform(-60.0, 60.0)
    gains = np.stack([amp[p] * np.exp(1j * phase[p]) * steering(direction + angles[p], antennas) for p in range(len(delays))], axis=1)
    return np.asarray(delays, dtype=float), gains


# BURST SYNTHESIS
def burst_symbols(rng, modulation, midamble, training_start=TRAINING_START):
    """Rotated symbols of one burst and the unrotated ones."""
    k = np.arange(BURST_SYMBOLS)
    if modulation == 0:
        sym = (1 - 2 * rng.integers(0, 2, BURST_SYMBOLS)).astype(complex)
        rot = np.exp(1j * math.pi / 2 * k)
    else:
        sym = np.exp(1j * 2 * math.pi * rng.integers(0, 8, BURST_SYMBOLS) / 8)
        rot = np.exp(1j * 3 * math.pi / 8 * k)
    sym[training_start : training_start + MIDAMBLE_LEN] = midamble
    return sym * rot


def synthesize(rng, symbols, delays, gains, start):
    """Noiseless received signal of every antenna on the fine grid of the window.

    start is the position of burst symbol 0 in window samples (fractional).
    """
    fine_len = BUFFER_LEN * DECIM + len(RX_FILTER) - 1
    out = np.zeros((gains.shape[0], fine_len), dtype=complex)
    reach = 3 * FINE
    offsets = np.arange(-reach, reach + 1)
    k = np.arange(BURST_SYMBOLS)
    for p, d in enumerate(delays):
        # Fine sample m is at (m - RX_DELAY) / FINE symbols from window sample 0
        centre = (start / 2.0 + d + k) * FINE + RX_DELAY
        idx = np.floor(centre).astype(int)[:, None] + offsets[None, :]
        u = (idx - RX_DELAY) / FINE - (start / 2.0 + d + k)[:, None]
        keep = (idx >= 0) & (idx < fine_len)
        base = np.zeros(fine_len, dtype=complex)
        np.add.at(base, idx[keep], (pulse(u) * symbols[:, None])[keep])
        out += gains[:, p : p + 1] * base[None, :]
    return out


def receive(rng, clean, esn0_db, antennas):
    """Noise, receive filter and decimation to 2 samples per symbol."""
    n0 = 10.0 ** (-esn0_db / 10.0)  # symbol energy is 1 per antenna
    sigma = math.sqrt(n0 * FINE / 2.0)
    noise = sigma * (rng.standard_normal(clean.shape) + 1j * rng.standard_normal(clean.shape))
    x = clean + noise
    y = np.stack([np.convolve(x[a], RX_FILTER, mode="valid") for a in range(antennas)])
    return y[:, ::DECIM][:, :BUFFER_LEN]


def quantize(y, level_db=-12.0):
    """Common gain for all antennas to the level below full scale, 12-bit I and Q."""
    rms = math.sqrt(np.mean(np.abs(y[:, :WINDOW_LEN]) ** 2))
    scale = (FULL_SCALE + 1) * 10.0 ** (level_db / 20.0) / max(rms, 1e-12)
    yi = np.clip(np.round(y.real * scale), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    yq = np.clip(np.round(y.imag * scale), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    return yi, yq


def true_peak(delays, gains, offset_samples):
    """Position of the noiseless energy peak in samples against nominal, with its energy profile."""
    grid = np.arange(-4.0, 14.0, 1.0 / 128.0)  # symbols after the nominal burst start
    resp = np.zeros((gains.shape[0], len(grid)), dtype=complex)
    for p, d in enumerate(delays):
        resp += gains[:, p : p + 1] * filtered_pulse(grid - d)[None, :]
    energy = np.sum(np.abs(resp) ** 2, axis=0)
    return 2.0 * grid[int(np.argmax(energy))] + offset_samples


def esn0_from_ebn0(ebn0_db, modulation):
    return ebn0_db + (0.0 if modulation == 0 else 10.0 * math.log10(3.0))
