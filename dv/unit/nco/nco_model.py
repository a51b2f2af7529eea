import math

NUM_CARRIERS = 35
MAX_ANT = 4
NCO_BITS = 32
NCO_MOD = 1 << NCO_BITS
INDEX_MOD = 1 << 25  # {frame, slot}
LATENCY = 8
COUNT_MAX = (1 << 7) - 1  # acquisition count
HOLD_DEPTH = 2  # estimates held per carrier
HOLD_AHEAD = 3  # slots a held target may lead the last strobe
PHASE_BITS = 13
AMPLITUDE = 32767
IQ_MAX = 2047
IQ_MIN = -2048


def signed32(value):
    value %= NCO_MOD
    return value - NCO_MOD if value >= NCO_MOD // 2 else value


def round_shift(value, shift):
    """value / 2^shift rounded half up, value a signed integer."""
    return (value + (1 << (shift - 1))) >> shift


def index_ahead(a, b):
    """a is 1 to HOLD_AHEAD slots after b, the range of a held target."""
    return 1 <= (a - b) % INDEX_MOD <= HOLD_AHEAD


def hold_insert(held, target, error):
    """Adds an on-time estimate to a carrier's hold; returns the estimates dropped.
    One with the same target is replaced, and a third estimate is dropped."""
    for n, (t, _e) in enumerate(held):
        if t == target:
            held[n] = (target, error)
            return 1
    if len(held) < HOLD_DEPTH:
        held.append((target, error))
        return 0
    return 1


def hold_strobe(held, index):
    """Strobe starting slot index; returns the applied error or None and the drops."""
    hit = None
    dropped = 0
    for t, e in list(held):
        if t == index:
            hit = e
            held.remove((t, e))
        elif not index_ahead(t, index):
            dropped += 1
            held.remove((t, e))
    return hit, dropped


def trig(phase):
    """Cosine and sine at the centre of the 13-bit phase step that holds phase."""
    step = phase >> (NCO_BITS - PHASE_BITS)
    angle = (step + 0.5) * 2.0 * math.pi / (1 << PHASE_BITS)
    return (int(math.floor(AMPLITUDE * math.cos(angle) + 0.5)),
            int(math.floor(AMPLITUDE * math.sin(angle) + 0.5)))


def saturate(value):
    return max(IQ_MIN, min(IQ_MAX, value))


def derotate(i, q, cos_value, sin_value):
    half = 1 << 14
    out_i = (i * cos_value + q * sin_value + half) >> 15
    out_q = (q * cos_value - i * sin_value + half) >> 15
    return saturate(out_i), saturate(out_q)


class Carrier:
    def __init__(self):
        self.reset()

    def reset(self):
        self.phase = 0
        self.base = 0
        self.freq = 0  # loop correction
        self.rate = 0  # loop integrator
        self.kp = 0
        self.ki = 0
        self.acq_kp = 0
        self.acq_count = 0
        self.bin = 0
        self.enable = 0
        self.count = 0  # estimates applied since the last restart, saturating
        self.seen = False
        self.last = 0
        self.pending = []  # (target, error), at most HOLD_DEPTH

    @property
    def word(self):
        return (self.base + self.freq) % NCO_MOD


class NcoModel:
    """Per-carrier phase, frequency loop and estimate timing."""

    def __init__(self, num_ant):
        self.num_ant = num_ant
        self.carriers = [Carrier() for _ in range(NUM_CARRIERS)]
        # (nco_freq, kp, ki, acq_kp, acq_count, bin, enable)
        self.settings = [(0, 0, 0, 0, 0, 0, 0) for _ in range(NUM_CARRIERS)]
        self.late = 0
        self.applied = []  # (carrier, slot index) of every estimate applied

    def set_settings(self, carrier, nco_freq, kp, ki, acq_kp=0, acq_count=0, bin_index=0, enable=0):
        self.settings[carrier] = (nco_freq % NCO_MOD, kp, ki, acq_kp, acq_count, bin_index, enable)

    def hard_reset(self):
        for c in self.carriers:
            c.reset()

    def clear(self):
        for n, c in enumerate(self.carriers):
            c.reset()
            c.base, c.kp, c.ki, c.acq_kp, c.acq_count, c.bin, c.enable = self.settings[n]

    def estimate(self, carrier, frame, slot, error):
        c = self.carriers[carrier]
        target = (frame * 8 + slot + 2) % INDEX_MOD
        if c.seen and not index_ahead(target, c.last):
            self.late += 1
            return
        self.late += hold_insert(c.pending, target, signed32(error))

    def strobe(self, carrier, frame, slot, boundary):
        c = self.carriers[carrier]
        index = (frame * 8 + slot) % INDEX_MOD
        hit, dropped = hold_strobe(c.pending, index)
        self.late += dropped
        c.seen = True
        c.last = index
        # A boundary takes the settings, then restarts, then applies the estimate.
        if boundary:
            new = self.settings[carrier]
            if new[5:] != (c.bin, c.enable):
                c.freq = 0
                c.rate = 0
                c.count = 0
            elif new != (c.base, c.kp, c.ki, c.acq_kp, c.acq_count, c.bin, c.enable):
                c.count = 0
            c.base, c.kp, c.ki, c.acq_kp, c.acq_count, c.bin, c.enable = new
        if hit is not None:
            acquiring = c.count < c.acq_count
            kp = c.acq_kp if acquiring else c.kp
            ki = 0 if acquiring else c.ki
            step_i = round_shift(hit, ki) if ki else 0
            step_p = round_shift(hit, kp) if kp else 0
            c.rate = signed32(c.rate + step_i)
            c.freq = signed32(c.freq + step_p + c.rate)
            c.count = min(c.count + 1, COUNT_MAX)
            self.applied.append((carrier, index))

    def word(self, carrier, samples):
        """Derotate one carrier word; returns the output samples and the word in force used."""
        c = self.carriers[carrier]
        cos_value, sin_value = trig(c.phase)
        out = []
        for a in range(MAX_ANT):
            if a < self.num_ant:
                out.append(derotate(samples[a][0], samples[a][1], cos_value, sin_value))
            else:
                out.append((0, 0))
        used = c.word
        c.phase = (c.phase + used) % NCO_MOD
        return out, used
