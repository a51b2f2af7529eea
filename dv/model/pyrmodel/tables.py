"""Training sequences, burst layout, 8PSK labels and pseudo-inverses."""

import functools
from dataclasses import dataclass, field

import numpy as np

from . import params as P

MIDAMBLE_SEED = 20240611
CENTRAL = 16
EXTEND = 5


# MIDAMBLE SEARCH
def periodic_autocorrelation(code):
    c = np.asarray(code, dtype=float)
    return np.array([np.dot(c, np.roll(c, -k)) for k in range(len(c))])


def extend_central(central):
    """Cyclic prefix and suffix of EXTEND symbols around the central part."""
    c = np.asarray(central)
    return np.concatenate([c[-EXTEND:], c, c[: P.MIDAMBLE_LEN - CENTRAL - EXTEND]])


def ls_matrix(midamble, taps):
    """Rows are observations at training symbols taps-1 .. 25, columns tap delays."""
    m = np.asarray(midamble, dtype=float)
    rows = P.MIDAMBLE_LEN - taps + 1
    a = np.empty((rows, taps))
    for n in range(rows):
        for k in range(taps):
            a[n, k] = m[taps - 1 + n - k]
    return a


def ls_noise_gain(midamble, taps):
    a = ls_matrix(midamble, taps)
    return float(np.trace(np.linalg.inv(a.T @ a)))


def _canonical_codes(codes):
    """Smallest 16-bit code over cyclic shifts, negation and reversal (bit 0 first)."""
    mask = (1 << CENTRAL) - 1
    codes = np.asarray(codes, dtype=np.int64)
    rev = np.zeros_like(codes)
    for k in range(CENTRAL):
        rev |= ((codes >> k) & 1) << (CENTRAL - 1 - k)
    best = np.full(codes.shape, mask + 1, dtype=np.int64)
    for base in (codes, codes ^ mask, rev, rev ^ mask):
        for k in range(CENTRAL):
            rotated = ((base >> k) | (base << (CENTRAL - k))) & mask
            best = np.minimum(best, rotated)
    return best


def _batch_ls_gain(mids, taps):
    rows = P.MIDAMBLE_LEN - taps + 1
    idx = taps - 1 + np.arange(rows)[:, None] - np.arange(taps)[None, :]
    a = mids[:, idx].astype(float)  # batch x rows x taps
    gram = np.einsum("brk,brl->bkl", a, a)
    return np.trace(np.linalg.inv(gram), axis1=1, axis2=2)


def _window_cross(cands, residual_rotation, span=7):
    """Largest energy over any span of consecutive shifts, each pair, in units of 26^2.

    The second sequence carries a residual rotation of 'residual_rotation' rad per
    symbol, which is what a wrong modulation hypothesis leaves on the midamble.
    """
    n = len(cands)
    size = 64
    rot = np.exp(1j * residual_rotation * np.arange(P.MIDAMBLE_LEN))
    fa = np.fft.fft(cands, size, axis=1)
    fb = np.fft.fft(cands * rot[None, :], size, axis=1)
    out = np.zeros((n, n))
    for i0 in range(0, n, 64):
        x = np.fft.ifft(fa[i0 : i0 + 64, None, :] * np.conj(fb[None, :, :]), axis=2)
        e = np.abs(x) ** 2
        e = np.concatenate([e, e[:, :, : span - 1]], axis=2)
        cs = np.concatenate([np.zeros(e.shape[:2] + (1,)), np.cumsum(e, axis=2)], axis=2)
        out[i0 : i0 + 64] = np.max(cs[:, :, span:] - cs[:, :, :-span], axis=2)
    return out / float(P.MIDAMBLE_LEN**2)


def search_midambles(seed=MIDAMBLE_SEED, count=P.NUM_TSC, zero_shifts=4, max_ls_gain=0.39, restarts=200):
    """Seeded search for eight training sequences that sync can tell apart.

    Central parts must have zero periodic autocorrelation at shifts 1 .. zero_shifts
    and are extended cyclically to 26 symbols. Every class (cyclic shift, negation,
    reversal) offers its shifts and reversals with a 7-tap LS noise gain below
    max_ls_gain. Seeded greedy restarts then pick one member of each of eight
    classes so that the worst pair, also under the residual rotation of a wrong
    modulation hypothesis, leaves the least correlation energy in a 7-symbol
    window. Two members of one class are never both used, because a cyclic
    shift of a sequence correlates fully with it.
    """
    codes = np.arange(1 << CENTRAL)
    central = 1 - 2 * ((codes[:, None] >> np.arange(CENTRAL)) & 1)
    corr = np.stack([(central * np.roll(central, -k, axis=1)).sum(1) for k in range(1, zero_shifts + 1)], 1)
    qualified = codes[np.all(corr == 0, axis=1)]
    classes = np.unique(_canonical_codes(qualified))

    members = []
    owner = []
    for ci, key in enumerate(classes):
        base = 1 - 2 * ((int(key) >> np.arange(CENTRAL)) & 1)
        for k in range(CENTRAL):
            members.append(extend_central(np.roll(base, k)))
            owner.append(ci)
    members = np.array(members)
    owner = np.array(owner)
    keep = _batch_ls_gain(members, P.MAX_TAPS) < max_ls_gain
    members = members[keep].astype(float)
    owner = owner[keep]

    delta = ROTATION_DELTA
    plus = _window_cross(members, delta)
    pair = np.maximum(_window_cross(members, 0.0), np.maximum(plus, plus.T))
    own = np.diag(plus).copy()
    np.fill_diagonal(pair, np.inf)

    rng = np.random.default_rng(seed)
    n = len(members)
    best = None
    for _ in range(restarts):
        chosen = [int(rng.integers(n))]
        while len(chosen) < count:
            used = np.isin(owner, owner[chosen])
            score = np.maximum(np.max(pair[:, chosen], axis=1), own)
            score = np.where(used, np.inf, score) + 1e-9 * rng.random(n)
            chosen.append(int(np.argmin(score)))
        worst = max(np.max(pair[np.ix_(chosen, chosen)][~np.eye(count, dtype=bool)]), np.max(own[chosen]))
        if best is None or worst < best[0]:
            best = (worst, chosen)
    mids = members[best[1]].astype(int)
    # Start every sequence with symbol +1 so the bit patterns are canonical.
    mids = mids * mids[:, :1]
    return mids


ROTATION_DELTA = np.pi / 8.0  # 3pi/8 hypothesis on a pi/2 burst, and the reverse


@functools.lru_cache(maxsize=1)
def _default_midambles():
    return search_midambles()


def default_midambles():
    return _default_midambles().copy()


# TABLES
LAYOUT_FIELDS = ("left_start", "left_length", "training_start", "right_start", "right_length", "burst_length")
DEFAULT_LAYOUT = (3, 58, 61, 87, 58, 148)


def gray_labels():
    return np.array([p ^ (p >> 1) for p in range(8)], dtype=int)


def pseudo_inverse(midamble, taps):
    """Real LS pseudo-inverse, taps x (27 - taps)."""
    a = ls_matrix(midamble, taps)
    return np.linalg.solve(a.T @ a, a.T)


def quantize_pinv(pinv):
    q = np.round(np.asarray(pinv) * (1 << P.PINV_FRAC))
    return np.clip(q, -(1 << 15), (1 << 15) - 1).astype(int)


@dataclass
class Tables:
    """One table bank as software loads it."""

    midambles: np.ndarray = None  # 8 x 26 of +-1
    layout: tuple = DEFAULT_LAYOUT
    labels: np.ndarray = field(default_factory=gray_labels)
    num_taps: int = P.MAX_TAPS
    pinv_override: np.ndarray = None  # 8 x L x (27 - L), quantized Q1.15, optional

    def __post_init__(self):
        if self.midambles is None:
            self.midambles = default_midambles()
        self.midambles = np.asarray(self.midambles, dtype=int)
        self.labels = np.asarray(self.labels, dtype=int)
        self._pinv = {}

    @property
    def training_start(self):
        return self.layout[2]

    @property
    def burst_length(self):
        return self.layout[5]

    def data_indices(self):
        """Burst symbol indices of the data fields, left half first."""
        left = range(self.layout[0], self.layout[0] + self.layout[1])
        right = range(self.layout[3], self.layout[3] + self.layout[4])
        return np.array(list(left) + list(right), dtype=int)

    def pinv(self, tsc, quantized=False):
        """Pseudo-inverse of one TSC for the bank's L, float or Q1.15 integers."""
        if self.pinv_override is not None:
            q = np.asarray(self.pinv_override[tsc])
            return q if quantized else q / float(1 << P.PINV_FRAC)
        key = (tsc, quantized)
        if key not in self._pinv:
            p = pseudo_inverse(self.midambles[tsc], self.num_taps)
            self._pinv[key] = quantize_pinv(p) if quantized else p
        return self._pinv[key]

    def symbol_to_bits(self, point):
        lab = self.labels[point]
        return [(lab >> 2) & 1, (lab >> 1) & 1, lab & 1]

    def bits_to_symbol(self, bits):
        lab = (bits[0] << 2) | (bits[1] << 1) | bits[2]
        return int(np.nonzero(self.labels == lab)[0][0])

    # Register images
    def midamble_words(self):
        words = []
        for m in self.midambles:
            v = 0
            for k, s in enumerate(m):
                if s < 0:
                    v |= 1 << k
            words.append(v)
        return words

    def pinv_words(self):
        """PINV[t][k][n] as (offset, value) pairs inside the bank, n up to 26 - L."""
        out = []
        for t in range(P.NUM_TSC):
            q = self.pinv(t, quantized=True)
            for k in range(q.shape[0]):
                for n in range(q.shape[1]):
                    out.append((0x2000 + 4 * ((8 * t + k) * 32 + n), int(q[k, n]) & 0xFFFF))
        return out

    def register_image(self):
        """(offset, value) pairs of a whole bank, offsets relative to the bank base."""
        regs = [(4 * t, w) for t, w in enumerate(self.midamble_words())]
        regs += [(0x40 + 4 * f, v) for f, v in enumerate(self.layout)]
        regs += [(0x80 + 4 * p, int(v)) for p, v in enumerate(self.labels)]
        regs.append((0xC0, self.num_taps))
        regs += self.pinv_words()
        return regs


def midamble_report(tables):
    lines = []
    for t, m in enumerate(tables.midambles):
        central = m[EXTEND : EXTEND + CENTRAL]
        r = periodic_autocorrelation(central)
        text = "".join("1" if s < 0 else "0" for s in m)
        sidelobes = " ".join(str(int(v)) for v in r[1:9])
        lines.append(
            f"TSC {t}: {text}  sidelobes {sidelobes}  "
            f"LS gain L=7 {ls_noise_gain(m, 7):.3f}"
        )
    return lines
