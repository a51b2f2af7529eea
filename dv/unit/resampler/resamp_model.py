NUM_CARRIERS = 35
MAX_ANT = 4
INDEX_MOD = 1 << 25  # {frame, slot}
UNITS = 1040  # position units per input sample
STEP = 768  # position units per output sample
TIME_UNIT = 3  # position units per 1/256 output sample
RAMP_LIMIT = 64
SLOT_QSYM = 625
IQ_MAX = 2047
IQ_MIN = -2048
THIRD = 43691
HOLD_DEPTH = 2  # estimates held per carrier
HOLD_AHEAD = 3  # slots a held target may lead the last strobe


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


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def mu_code(position):
    """Fractional interval in Q0.16 for a position in 1/1040 input sample."""
    coarse, fine = position >> 4, position & 15
    return (coarse * 65536 * 2 + 65) // 130 + (fine * 4096 * 2 + 65) // 130


def weights(position):
    """Tap weights in Q.17 for taps x[-1], x[0], x[1], x[2]."""
    m = mu_code(position)
    p = ((m * m + (1 << 15)) >> 16) - m
    pm = (p * m + (1 << 15)) >> 16
    left = ((2 * p - pm) * THIRD + (1 << 16)) >> 17
    right = ((pm + p) * THIRD + (1 << 16)) >> 17
    return [left, pm - p + (1 << 17) - 2 * m, 2 * m - pm, right]


def saturate(value):
    return max(IQ_MIN, min(IQ_MAX, value))


def interpolate(taps, w):
    total = sum(t * c for t, c in zip(taps, w))
    return saturate((total + (1 << 16)) >> 17)


class Carrier:
    def __init__(self):
        self.position = 0
        self.ramp = 0
        self.left = 0
        self.history = []  # (clipped, samples), oldest first, at most 3
        self.seen = False
        self.last = 0
        self.pending = []  # (target, error), at most HOLD_DEPTH
        self.inputs = 0  # words taken since reset
        self.outputs = 0
        self.applied = 0  # total ramp applied since reset, 1/256 sample


class ResamplerModel:
    def __init__(self, num_ant):
        self.num_ant = num_ant
        self.gain_shift = 2
        self.ramp_max = 4
        self.guard = 616
        self.late = 0
        self.reset()

    def reset(self):
        self.carriers = [Carrier() for _ in range(NUM_CARRIERS)]

    def config(self, gain_shift, ramp_max, guard):
        self.gain_shift, self.ramp_max, self.guard = gain_shift, ramp_max, guard

    def estimate(self, carrier, frame, slot, error):
        c = self.carriers[carrier]
        target = (frame * 8 + slot + 2) % INDEX_MOD
        if c.seen and not index_ahead(target, c.last):
            self.late += 1
            return
        self.late += hold_insert(c.pending, target, error)

    def strobe(self, carrier, frame, slot):
        c = self.carriers[carrier]
        index = (frame * 8 + slot) % INDEX_MOD
        correction = 0
        hit, dropped = hold_strobe(c.pending, index)
        self.late += dropped
        if hit is not None:
            correction = hit if self.gain_shift == 0 else round_shift(hit, self.gain_shift)
        c.seen = True
        c.last = index
        c.ramp = correction
        c.left = max(0, SLOT_QSYM - self.guard) // 2

    def word(self, carrier, clipped, samples):
        """One input word; returns a list of (clipped, samples, time) outputs.

        time is the output instant in input samples from the carrier's first word,
        exact as a fraction numerator over UNITS.
        """
        c = self.carriers[carrier]
        history = [(0, [(0, 0)] * MAX_ANT)] * (3 - len(c.history)) + c.history
        taps = history + [(clipped, samples)]
        tap_clipped = int(any(t[0] for t in taps))
        limit = min(self.ramp_max, RAMP_LIMIT)
        outputs = []
        while c.position < UNITS:
            w = weights(c.position)
            out = []
            for a in range(MAX_ANT):
                if a < self.num_ant:
                    out.append((interpolate([t[1][a][0] for t in taps], w),
                                interpolate([t[1][a][1] for t in taps], w)))
                else:
                    out.append((0, 0))
            time_units = (c.inputs - 2) * UNITS + c.position
            outputs.append((tap_clipped, out, time_units, c.inputs >= 3))
            step = 0
            if c.left > 0:
                step = max(-limit, min(limit, c.ramp))
                c.ramp -= step
                c.left -= 1
                c.applied += step
            c.position += STEP + TIME_UNIT * step
        c.position -= UNITS
        c.history = (c.history + [(clipped, samples)])[-3:]
        c.inputs += 1
        c.outputs += len(outputs)
        return outputs
