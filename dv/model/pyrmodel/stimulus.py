"""Bursts, channels, antennas and the wideband antenna streams."""

import math
from dataclasses import dataclass, field

import numpy as np

from . import params as P
from . import pulse
from .tables import Tables

GMSK = "gmsk"
PSK8 = "8psk"
ROTATION = {GMSK: math.pi / 2.0, PSK8: 3.0 * math.pi / 8.0}
BITS_PER_SYMBOL = {GMSK: 1, PSK8: 3}
POINTS = np.exp(2j * np.pi * np.arange(8) / 8.0)
TAIL_POINT = 0


# BURSTS
@dataclass
class Burst:
    modulation: str
    tsc: int
    points: np.ndarray  # constellation point per burst symbol, GMSK uses 0 and 4
    bits: np.ndarray  # data bits in record order

    @property
    def symbols(self):
        return POINTS[self.points]

    def rotated(self):
        n = np.arange(len(self.points))
        return self.symbols * np.exp(1j * ROTATION[self.modulation] * n)


def make_burst(rng, tables, modulation=GMSK, tsc=0):
    """Random data around the midamble of a TSC, tails at point 0."""
    length = tables.burst_length
    points = np.full(length, TAIL_POINT, dtype=int)
    t0 = tables.training_start
    points[t0 : t0 + P.MIDAMBLE_LEN] = np.where(tables.midambles[tsc] > 0, 0, 4)
    data = tables.data_indices()
    if modulation == GMSK:
        bits = rng.integers(0, 2, size=len(data))
        points[data] = 4 * bits
    else:
        bits = rng.integers(0, 2, size=3 * len(data))
        for i, n in enumerate(data):
            points[n] = tables.bits_to_symbol(bits[3 * i : 3 * i + 3])
    return Burst(modulation, tsc, points, np.asarray(bits, dtype=int))


def random_burst(rng, tables, modulation=GMSK):
    """Random symbols over the whole burst, with no midamble and no TSC (-1)."""
    length = tables.burst_length
    if modulation == GMSK:
        points = 4 * rng.integers(0, 2, size=length)
    else:
        points = rng.integers(0, 8, size=length)
    return Burst(modulation, -1, points.astype(int), np.zeros(0, dtype=int))


def interferer_burst(rng, tables, spec, modulation, tsc):
    """An interferer's burst: a normal burst on another TSC, or random symbols
    throughout when spec["symbols"] is "random"."""
    mod_i = spec.get("modulation", modulation)
    if spec.get("symbols") == "random":
        return random_burst(rng, tables, mod_i)
    return make_burst(rng, tables, mod_i, spec.get("tsc", (tsc + 1) % P.NUM_TSC))


# MULTIPATH PROFILES
@dataclass
class Profile:
    name: str
    delays: tuple  # symbols
    powers_db: tuple
    angles: tuple = None  # degrees relative to the signal's direction

    def powers(self):
        p = 10.0 ** (np.asarray(self.powers_db, dtype=float) / 10.0)
        return p / p.sum()

    def angle_offsets(self):
        if self.angles is None:
            return np.zeros(len(self.delays))
        return np.asarray(self.angles, dtype=float)


PROFILES = {
    "single": Profile("single", (0.0,), (0.0,)),
    "two_path": Profile("two_path", (0.0, 2.6), (0.0, -3.0), (0.0, 8.0)),
    "urban6": Profile(
        "urban6",
        (0.0, 0.8, 1.7, 2.6, 3.8, 5.0),
        (-3.0, 0.0, -2.0, -6.0, -8.0, -10.0),
        (0.0, 4.0, -6.0, 9.0, -12.0, 15.0),
    ),
    "weak_lead": Profile("weak_lead", (0.0, 1.2, 2.9), (-10.0, 0.0, -4.0), (0.0, -3.0, 5.0)),
    # A weak path 5 symbols ahead of the main one, both from the signal's direction
    "late5": Profile("late5", (0.0, 5.0), (-10.0, 0.0)),
}

# Fixed tap phases of the static channels, so a static profile is one channel.
_STATIC_PHASES = np.array([0.0, 2.1, 4.4, 1.3, 5.2, 3.3])


@dataclass
class Path:
    delay: float  # symbols
    gain: complex
    angle: float  # degrees


def draw_paths(profile, rng=None, fading="rayleigh", angle=0.0):
    """Taps of one burst: Rayleigh block fading, static with fixed phases, or
    "phase", static with a random phase on every path."""
    powers = profile.powers()
    offsets = profile.angle_offsets()
    paths = []
    for i, (d, p) in enumerate(zip(profile.delays, powers)):
        if fading == "rayleigh":
            g = (rng.normal() + 1j * rng.normal()) * math.sqrt(p / 2.0)
        elif fading == "phase":
            g = math.sqrt(p) * np.exp(1j * rng.uniform(0.0, 2.0 * math.pi))
        else:
            g = math.sqrt(p) * np.exp(1j * _STATIC_PHASES[i % len(_STATIC_PHASES)])
        paths.append(Path(float(d), complex(g), angle + offsets[i]))
    return paths


def steering(angle_deg, antennas):
    """Half-wavelength uniform linear array, antenna 0 as phase reference."""
    a = np.arange(antennas)
    return np.exp(-1j * math.pi * a * math.sin(math.radians(angle_deg)))


# EMITTERS
@dataclass
class Emitter:
    """One burst on the air with its channel, as seen by the array."""

    burst: Burst
    paths: list
    power_db: float = 0.0  # mean power per antenna relative to the reference
    timing: float = 0.0  # symbols late against nominal
    freq_hz: float = 0.0
    phase: float = 0.0

    def amplitude(self):
        return 10.0 ** (self.power_db / 20.0)


def _pulse_train(b, u):
    """Sum over n of b[n] c0(u - n) for arrays of times u in symbols."""
    span = int(math.ceil(pulse.HALF_SPAN)) + 1
    base = np.floor(u).astype(int)
    out = np.zeros(u.shape, dtype=complex)
    for j in range(-span, span + 1):
        n = base + j
        ok = (n >= 0) & (n < len(b))
        if not np.any(ok):
            continue
        out[ok] += b[n[ok]] * pulse.c0(u[ok] - n[ok])
    return out


def emitter_signal(em, times, antennas):
    """Antenna signals of one emitter at times in symbols from nominal symbol 0."""
    b = em.burst.rotated()
    out = np.zeros((antennas, len(times)), dtype=complex)
    for path in em.paths:
        wave = path.gain * _pulse_train(b, times - em.timing - path.delay)
        out += steering(path.angle, antennas)[:, None] * wave[None, :]
    rot = np.exp(1j * (2.0 * math.pi * em.freq_hz * times * P.SYMBOL_TIME + em.phase))
    return em.amplitude() * out * rot[None, :]


def noise_variance(ebn0_db, modulation, sps=P.SPS, power=1.0):
    """Complex noise variance per sample for a reference power per antenna."""
    esn0 = 10.0 ** (ebn0_db / 10.0) * BITS_PER_SYMBOL[modulation]
    return power * sps / esn0


def complex_noise(rng, shape, variance):
    return (rng.normal(size=shape) + 1j * rng.normal(size=shape)) * math.sqrt(variance / 2.0)


# Receive filter of the burst-level noise: unit passband gain, cut off where the
# bank's prototype is (130 kHz), so N0 keeps its meaning and one T/2 phase sees
# the noise a real front end leaves.
NOISE_CUTOFF_HZ = 130e3
NOISE_TAPS = 41


def receive_filter(sps=P.SPS):
    fc = NOISE_CUTOFF_HZ / (sps * float(P.SYMBOL_RATE))
    n = np.arange(NOISE_TAPS) - (NOISE_TAPS - 1) / 2.0
    g = 2.0 * fc * np.sinc(2.0 * fc * n) * np.kaiser(NOISE_TAPS, 7.0)
    return g / np.sum(g)


def band_noise(rng, shape, variance, kind="bank"):
    """White noise of the given variance over the full rate, then the receive filter."""
    if kind == "white":
        return complex_noise(rng, shape, variance)
    g = receive_filter()
    pad = len(g) - 1
    raw = complex_noise(rng, shape[:-1] + (shape[-1] + pad,), variance)
    out = np.zeros(shape, dtype=complex)
    for idx in np.ndindex(shape[:-1]):
        out[idx] = np.convolve(raw[idx], g, mode="valid")
    return out


# BURST-LEVEL WINDOWS
@dataclass
class Window:
    """A capture window at 2 samples per symbol as the burst memory holds it."""

    samples: np.ndarray  # antennas x samples, complex, IQ scale when quantized
    nominal: int  # window sample of the nominal burst start
    half_sample: int = 0  # burst start is half a sample after 'nominal'
    gain_db: float = 0.0
    clip_count: int = 0


def burst_window(emitters, antennas, noise_var=0.0, rng=None, pre=20, length=188, half_sample=0, noise="bank"):
    """Window of 2 * length samples, nominal burst start 2 * pre samples in."""
    n = 2 * length
    nominal = 2 * pre
    times = (np.arange(n) - nominal) / 2.0 - 0.25 * half_sample
    x = np.zeros((antennas, n), dtype=complex)
    for em in emitters:
        x += emitter_signal(em, times, antennas)
    if noise_var > 0.0:
        x += band_noise(rng, x.shape, noise_var, noise)
    return Window(x, nominal, half_sample)


def quantize_iq(x, scale, bits=P.IQ_BITS):
    """Round x * scale to signed I/Q of the given width, counting clipped samples."""
    top = (1 << (bits - 1)) - 1
    re = np.round(np.real(x) * scale)
    im = np.round(np.imag(x) * scale)
    clipped = (np.abs(re) > top) | (re < -top - 1) | (np.abs(im) > top) | (im < -top - 1)
    re = np.clip(re, -top - 1, top)
    im = np.clip(im, -top - 1, top)
    return re + 1j * im, int(np.count_nonzero(clipped))


# SCENARIOS AT BURST LEVEL
@dataclass
class BurstCase:
    """Everything one burst-level test case needs to know about its truth."""

    window: Window
    burst: Burst
    emitters: list
    noise_var: float
    truth_timing: float  # samples at 2 sps, strongest path against nominal


def strongest_delay(paths, antennas=4):
    """Delay of the peak of the composite response energy, summed over antennas.

    This is what the sync's single-lag energy looks for; for one path it is the
    path's delay.
    """
    lo = min(p.delay for p in paths) - 2.0
    hi = max(p.delay for p in paths) + 2.0
    t = np.arange(lo, hi, 1.0 / 128.0)
    resp = np.zeros((antennas, len(t)), dtype=complex)
    for p in paths:
        resp += p.gain * steering(p.angle, antennas)[:, None] * pulse.c0(t - p.delay)[None, :]
    return float(t[int(np.argmax(np.sum(np.abs(resp) ** 2, axis=0)))])


def make_case(
    rng,
    tables,
    modulation=GMSK,
    tsc=0,
    profile="single",
    fading="static",
    ebn0_db=30.0,
    antennas=4,
    angle=0.0,
    timing=0.0,
    freq_hz=0.0,
    interferers=(),
    pre=20,
    length=188,
    half_sample=0,
    empty=False,
    noise="bank",
):
    """One window with the desired burst, optional interferers and AWGN.

    interferers: dicts with keys cir_db, angle, tsc, modulation, symbols, timing,
    profile, fading, freq_hz. Eb/N0 is per antenna for the desired signal. noise is
    "bank" (band-limited like the front end) or "white" (white at 2 samples per
    symbol, as in the combiner's two-wave case).
    """
    burst = make_burst(rng, tables, modulation, tsc)
    paths = draw_paths(PROFILES[profile], rng, fading, angle)
    phase = rng.uniform(0, 2 * math.pi)
    desired = Emitter(burst, paths, 0.0, timing, freq_hz, phase)
    emitters = [] if empty else [desired]
    for spec in interferers:
        b_i = interferer_burst(rng, tables, spec, modulation, tsc)
        p_i = draw_paths(PROFILES[spec.get("profile", "single")], rng, spec.get("fading", "static"), spec.get("angle", -40.0))
        emitters.append(
            Emitter(
                b_i,
                p_i,
                -spec.get("cir_db", 0.0),
                spec.get("timing", 0.0),
                spec.get("freq_hz", 0.0),
                rng.uniform(0, 2 * math.pi),
            )
        )
    nv = noise_variance(ebn0_db, modulation)
    window = burst_window(emitters, antennas, nv, rng, pre, length, half_sample, noise)
    truth = 2.0 * (timing + strongest_delay(paths, antennas))
    return BurstCase(window, burst, emitters, nv, truth)


# WIDEBAND STREAM
@dataclass
class SlotPlan:
    """Content of one (carrier, slot) in one TDMA frame."""

    modulation: str = GMSK
    tsc: int = 0
    level_db: float = -30.0  # per antenna, dB relative to full scale (rms)
    profile: str = "single"
    fading: str = "static"
    angle: float = 0.0
    timing: float = 0.0  # symbols late
    interferers: tuple = ()  # dicts as in make_case, cir_db relative to this slot
    empty: bool = False


@dataclass
class CarrierPlan:
    bin: int
    frame_offset: int = 0  # quarter symbols
    freq_hz: float = 0.0  # carrier offset from the bin centre
    slots: dict = field(default_factory=dict)  # (frame, slot) or slot -> SlotPlan

    def plan_for(self, frame, slot):
        if (frame, slot) in self.slots:
            return self.slots[(frame, slot)]
        return self.slots.get(slot)


@dataclass
class BurstTruth:
    carrier: int
    frame: int
    slot: int
    plan: SlotPlan
    burst: Burst
    emitters: list
    start_time: float  # seconds, nominal symbol 0 of the burst


def wideband_streams(
    plans,
    num_samples,
    rng,
    antennas=4,
    latency=0.0,
    noise_dbfs=None,
    full_scale=32768.0,
    tables=None,
):
    """Four antenna streams at 12.8 MS/s, with every planned burst on its carrier.

    Quarter symbol q of carrier c is at signal time (q + frame_offset) T/4 + latency,
    where latency is the front end's delay from input sample 0 to quarter symbol 0.
    noise_dbfs is the complex noise power per antenna over the whole input band.
    Returns float samples (16-bit scale, unclipped) and the burst truths.
    """
    tables = tables or Tables()
    fs = float(P.INPUT_RATE)
    t_end = num_samples / fs
    out = np.zeros((antennas, num_samples), dtype=complex)
    truths = []
    qsym_time = P.SYMBOL_TIME / 4.0
    span = pulse.HALF_SPAN + 8.0
    for c, plan in enumerate(plans):
        if plan is None:
            continue
        f_c = P.bin_frequency(plan.bin) + plan.freq_hz
        frame_time = P.QSYM_PER_FRAME * qsym_time
        first_frame = int(math.floor((0.0 - latency) / frame_time)) - 1
        last_frame = int(math.ceil((t_end - latency) / frame_time)) + 1
        for f in range(max(first_frame, 0), last_frame + 1):
            for s in range(P.SLOTS_PER_FRAME):
                sp = plan.plan_for(f, s)
                if sp is None:
                    continue
                q = f * P.QSYM_PER_FRAME + s * P.QSYM_PER_SLOT + plan.frame_offset
                t0 = q * qsym_time + latency
                t_lo = t0 + (sp.timing - span) * P.SYMBOL_TIME
                t_hi = t0 + (sp.timing + P.BURST_SYMBOLS + 10.0 + span) * P.SYMBOL_TIME
                i0 = max(int(math.floor(t_lo * fs)), 0)
                i1 = min(int(math.ceil(t_hi * fs)), num_samples)
                burst = make_burst(rng, tables, sp.modulation, sp.tsc)
                paths = draw_paths(PROFILES[sp.profile], rng, sp.fading, sp.angle)
                ems = [] if sp.empty else [Emitter(burst, paths, 0.0, sp.timing, 0.0, rng.uniform(0, 2 * math.pi))]
                for spec in sp.interferers:
                    b_i = interferer_burst(rng, tables, spec, sp.modulation, sp.tsc)
                    p_i = draw_paths(PROFILES[spec.get("profile", "single")], rng, spec.get("fading", "static"), spec.get("angle", -40.0))
                    ems.append(Emitter(b_i, p_i, -spec.get("cir_db", 0.0), spec.get("timing", 0.0), spec.get("freq_hz", 0.0), rng.uniform(0, 2 * math.pi)))
                truths.append(BurstTruth(c, f, s, sp, burst, ems, t0))
                if i1 <= i0:
                    continue
                t_abs = np.arange(i0, i1) / fs
                sym_t = (t_abs - t0) / P.SYMBOL_TIME
                amp = full_scale * 10.0 ** (sp.level_db / 20.0)
                carrier_rot = np.exp(2j * math.pi * f_c * t_abs)
                for em in ems:
                    # The burst's own offset is the carrier's, so set it on the rotation.
                    sig = emitter_signal(em, sym_t, antennas)
                    out[:, i0:i1] += amp * sig * carrier_rot[None, :]
    if noise_dbfs is not None:
        nv = (full_scale**2) * 10.0 ** (noise_dbfs / 10.0)
        out += complex_noise(rng, out.shape, nv)
    return out, truths


def to_input_words(x):
    """Round and saturate to 16-bit I/Q; returns (I, Q) int arrays and a clip count."""
    q, clips = quantize_iq(x, 1.0, P.IN_IQ_BITS)
    return np.real(q).astype(np.int64), np.imag(q).astype(np.int64), clips
