"""Prefilter reference models: double-precision MMSE-DFE and the bit-accurate solver and filter."""

import math

import numpy as np

FF_TAPS = 16
MAX_TAPS = 7
BAND = MAX_TAPS - 1
ZPAD = 16
BURST_SYMBOLS = 148
ZLEN = BURST_SYMBOLS + 2 * ZPAD
MIDAMBLE_LEN = 26
OUT_SCALE = 4096.0  # target weight of the decided symbol after the prefilter
S2_FLOOR_SHIFT = 16  # noise floor, channel power / 2^16
D_MIN = 1 << 24  # smallest pivot passed to the square root, Q2.44
SAT16 = 32767
SAT32 = (1 << 31) - 1
ONE30 = 1 << 30
ONE21 = 1 << 21


# INTEGER HELPERS
def round_shift(x, s):
    """x / 2^s rounded half up for s > 0, x * 2^-s otherwise."""
    if s > 0:
        return (x + (1 << (s - 1))) >> s
    return x << (-s)


# SATURATION COUNTS
# Every saturating step counts the values it clipped, by rail, so that a test can show that its
# stimulus reached both rails.
SAT_STEPS = ("operand", "factor", "noise", "row", "filter", "taps", "channel", "output")
sat_hits = {step: [0, 0] for step in SAT_STEPS}
sat_range = {step: [0, 0] for step in SAT_STEPS}  # lowest and highest value before saturation


def clear_sat_hits():
    for step in SAT_STEPS:
        sat_hits[step] = [0, 0]
        sat_range[step] = [0, 0]


def note_value(step, x):
    sat_range[step][0] = min(sat_range[step][0], x)
    sat_range[step][1] = max(sat_range[step][1], x)


def sat(x, limit, step):
    """Symmetric saturation to +-limit; step names the counter of clipped values."""
    note_value(step, x)
    if x > limit:
        sat_hits[step][0] += 1
        return limit
    if x < -limit:
        sat_hits[step][1] += 1
        return -limit
    return x


def mul(a, b):
    """Real product of two 32-bit operands as the solver forms it: a*b/2^16 less the low product."""
    ah, al = a >> 16, a & 0xFFFF
    bh, bl = b >> 16, b & 0xFFFF
    return ((ah * bh) << 16) + ah * bl + al * bh


def cmul(a, b):
    return (mul(a[0], b[0]) - mul(a[1], b[1]), mul(a[0], b[1]) + mul(a[1], b[0]))


def cmulc(a, b):
    """a times the conjugate of b."""
    return (mul(a[0], b[0]) + mul(a[1], b[1]), mul(a[1], b[0]) - mul(a[0], b[1]))


def cadd(a, b, sign=1):
    return (a[0] + sign * b[0], a[1] + sign * b[1])


def cmap(fn, a):
    return (fn(a[0]), fn(a[1]))


def rnd30(x):
    """Accumulator value (Q2.44) to an operand (Q1.30)."""
    return cmap(lambda v: sat(round_shift(v, 14), SAT32, "operand"), x)


# RECIPROCAL SQUARE ROOT, BIT-ACCURATE
def _seed(index):
    odd, k = index >> 5, index & 31
    if odd:
        lo, hi = 2 + k / 16, 2 + (k + 1) / 16
    else:
        lo, hi = 1 + k / 32, 1 + (k + 1) / 32
    y0 = int(round(2.0 / (math.sqrt(lo) + math.sqrt(hi)) * 512))
    return y0, (y0 * y0) >> 2


SEEDS = [_seed(i) for i in range(64)]


def rsqrt(x, in_w=48):
    """Mantissa (Q1.23) and exponent of 1/sqrt(x): y = mant * 2^-23 * 2^-exp."""
    if x == 0:
        return 0, 0
    lead = x.bit_length() - 1
    top = ((x << 24) << (in_w - 1 - lead)) >> in_w
    top &= (1 << 24) - 1
    odd = lead & 1
    y0, y0sq = SEEDS[(odd << 5) | ((top >> 18) & 31)]
    u = top if odd else top >> 1
    t0 = (u >> 8) * y0sq
    d0 = ((0xC0000000 - t0) & 0xFFFFFFFF) >> 15
    y1f = y0 * d0
    y1 = 0xFFFF if (y1f >> 25) & 1 else (y1f >> 9) & 0xFFFF
    uy = (((u >> 8) * y1) << 8) + (u & 0xFF) * y1
    p = (uy >> 15) & 0xFFFFFF
    e1f = (1 << 39) - (((p >> 8) * y1) << 8) - (p & 0xFF) * y1
    e1 = max(-(1 << 15), min((1 << 15) - 1, e1f >> 13))
    y2 = (y1 << 27) + y1 * e1 + (1 << 19)
    return (y2 >> 20) & 0xFFFFFF, lead >> 1


# CHANNEL OF ONE DIRECTION
def direction_taps(c, num_taps, left):
    """Taps 0..6 of the channel seen by one half, zero from num_taps on."""
    taps = [tuple(c[k]) if k < num_taps else (0, 0) for k in range(MAX_TAPS)]
    if left:
        taps = [taps[num_taps - 1 - k] if k < num_taps else (0, 0) for k in range(MAX_TAPS)]
    return taps


def effective_taps(num_taps):
    return MAX_TAPS if num_taps == 0 else min(num_taps, MAX_TAPS)


# BIT-ACCURATE SOLVER, ONE DIRECTION
def solve_direction(cd, sigma2):
    """cd: 7 integer taps (I, Q); sigma2: noise power. Returns the lane results."""
    power = sum(i * i + q * q for i, q in cd)
    s2 = max(sigma2, power >> S2_FLOOR_SHIFT, 1)
    energy = power + s2
    e = (energy.bit_length() + 1) >> 1
    cn = [(i << (30 - e), q << (30 - e)) for i, q in cd] + [(0, 0)] * (FF_TAPS - MAX_TAPS)
    s2n = s2 << (44 - 2 * e)

    # band of the system, W[(m, d)] = R[m + d][m] in Q2.44
    win = {}
    for d in range(MAX_TAPS):
        acc = (s2n if d == 0 else 0, 0)
        for b in range(MAX_TAPS - d):
            acc = cadd(acc, cmulc(cn[d + b], cn[b]))
            win[(b, d)] = acc
    fresh = [win[(BAND - d, d)] for d in range(MAX_TAPS)]
    vec = [cmul(cn[m], (ONE30, 0)) for m in range(FF_TAPS)]

    # factorization with forward substitution
    lmat, wvec, invs = {}, [None] * FF_TAPS, [None] * FF_TAPS
    gsum = (0, 0)
    for k in range(FF_TAPS):
        t = min(BAND, FF_TAPS - 1 - k)
        pivot = win[(k, 0)][0]
        mant, exp = rsqrt(max(pivot, D_MIN))
        inv = (mant << 7, 0)
        shift = exp - 8
        invs[k] = (inv, shift)

        def scale(src):
            prod = cmul(rnd30(src), inv)
            return cmap(lambda v: sat(round_shift(v, shift), SAT32, "factor"), prod)

        col = {}
        for a in range(1, t + 1):
            col[a] = scale(fresh[BAND] if a == BAND else win[(k, a)])
            lmat[(k, a)] = col[a]
        w = scale(vec[k])
        wvec[k] = w
        gsum = cadd(gsum, cmulc(w, w))
        for b in range(1, t + 1):
            for a in range(b, t + 1):
                init = fresh[BAND - b] if a == BAND else win[(k + b, a - b)]
                win[(k + b, a - b)] = cadd(init, cmulc(col[a], col[b]), -1)
        for a in range(1, t + 1):
            vec[k + a] = cadd(vec[k + a], cmul(col[a], w), -1)

    # noise after the prefilter, 2^24 (g0 - g0^2)
    g30 = rnd30(gsum)
    s2_out = round_shift(gsum[0] - mul(g30[0], g30[0]), 20)
    note_value("noise", s2_out)
    if s2_out > (1 << 32) - 1:
        sat_hits["noise"][0] += 1
        s2_out = (1 << 32) - 1
    elif s2_out < 0:
        sat_hits["noise"][1] += 1
        s2_out = 0

    # back substitution
    ff = [None] * FF_TAPS
    for i in range(FF_TAPS - 1, -1, -1):
        t = min(BAND, FF_TAPS - 1 - i)
        acc = cmul(wvec[i], (ONE21, 0))
        for a in range(1, t + 1):
            acc = cadd(acc, cmulc(ff[i + a], lmat[(i, a)]), -1)
        part = cmap(lambda v: sat(round_shift(v, 14), SAT32, "row"), acc)
        inv, shift = invs[i]
        ff[i] = cmap(lambda v: sat(round_shift(v, shift), SAT32, "filter"), cmul(part, inv))

    # block scaling of the filter
    peak = max(max(abs(i), abs(q)) for i, q in ff)
    qshift = peak.bit_length() - 15
    fq = [cmap(lambda v: sat(round_shift(v, qshift), SAT16, "taps"), f) for f in ff]
    out_shift = e + 9 - qshift

    # shortened channel: the filter's own response to the channel
    b = []
    for k in range(MAX_TAPS):
        acc = (0, 0)
        for l in range(MAX_TAPS - k):
            acc = cadd(acc, (cd[l + k][0] * fq[l][0] + cd[l + k][1] * fq[l][1],
                             cd[l + k][1] * fq[l][0] - cd[l + k][0] * fq[l][1]))
        b.append(cmap(lambda v: sat(round_shift(v, out_shift), SAT16, "channel"), acc))

    return {
        "fq": fq, "shift": out_shift, "b": b, "sigma2": s2_out,
        "e": e, "f": ff, "w": wvec, "g": gsum[0], "qshift": qshift,
    }


def solve(c, num_taps, sigma2):
    """Both directions. c: 7 taps (I, Q); returns right, left and the mean noise."""
    taps = effective_taps(num_taps)
    right = solve_direction(direction_taps(c, taps, False), sigma2)
    left = solve_direction(direction_taps(c, taps, True), sigma2)
    mean = (right["sigma2"] + left["sigma2"] + 1) >> 1
    return right, left, mean


# BIT-ACCURATE FILTER
def fir(fq, shift, window):
    """sum over l of conj(fq[l]) window[l], rounded and saturated to 16 bits."""
    re = im = 0
    for (fi, fqv), (zi, zq) in zip(fq, window):
        re += fi * zi + fqv * zq
        im += fi * zq - fqv * zi
    return (sat(round_shift(re, shift), SAT16, "output"),
            sat(round_shift(im, shift), SAT16, "output"))


def layout_split(layout):
    """First right-half symbol and the burst length used by the filter."""
    burst_len = min(layout[5], BURST_SYMBOLS)
    split = min(layout[2] + MIDAMBLE_LEN // 2, burst_len)
    return split, burst_len


def filter_burst(zbuf, right, left, num_taps, layout):
    """y' for burst symbols 0 .. N-1 as {entry: (I, Q)}; zbuf holds ZLEN entries from symbol -ZPAD."""
    taps = effective_taps(num_taps)
    split, burst_len = layout_split(layout)

    def z(n):
        j = n + ZPAD
        return tuple(zbuf[j]) if 0 <= j < ZLEN else (0, 0)

    out = {}
    for n in range(split, burst_len):
        out[n + ZPAD] = fir(right["fq"], right["shift"], [z(n + l) for l in range(FF_TAPS)])
    for n in range(split - 1, -1, -1):
        out[n + ZPAD] = fir(left["fq"], left["shift"], [z(n + taps - 1 - l) for l in range(FF_TAPS)])
    return out


# DOUBLE-PRECISION MMSE-DFE
def design_double(cd, sigma2):
    """Feedforward filter f (y'[n] = sum conj(f[l]) z[n+l]), response g and noise, on the output scale.

    The decided symbol is a[n], 15 symbols behind the newest sample in the filter. The
    feedback covers every older symbol that reaches the filter, so the system holds the
    current and the 15 newer symbols and the noise.
    """
    power = sum(i * i + q * q for i, q in cd)
    s2 = float(max(sigma2, power >> S2_FLOOR_SHIFT, 1))
    cd = np.array([complex(i, q) for i, q in cd])
    h = np.zeros((FF_TAPS, FF_TAPS), dtype=complex)  # column p: symbol a[n + p]
    for p in range(FF_TAPS):
        for k in range(MAX_TAPS):
            if p + k < FF_TAPS:
                h[p + k, p] = cd[k]
    r = h @ h.conj().T + s2 * np.eye(FF_TAPS)
    f = np.linalg.solve(r, h[:, 0])
    g0 = float(np.real(np.vdot(f, h[:, 0])))
    b = np.array([np.vdot(f, np.concatenate([cd[k:], np.zeros(FF_TAPS - MAX_TAPS + k)])) for k in range(MAX_TAPS)])
    return {
        "f": f * OUT_SCALE, "b": b * OUT_SCALE, "g0": g0,
        "sigma2": OUT_SCALE ** 2 * g0 * (1.0 - g0), "mmse": 1.0 - g0,
    }


def design_double_full(cd, sigma2):
    """The same design from the whole problem: the filter sees symbols a[n-6] .. a[n+15], the
    feedback target has b[0] = 1, and the error covariance of the target picks the feedback."""
    power = sum(i * i + q * q for i, q in cd)
    s2 = float(max(sigma2, power >> S2_FLOOR_SHIFT, 1))
    cd = np.array([complex(i, q) for i, q in cd])
    width = FF_TAPS + BAND
    h = np.zeros((FF_TAPS, width), dtype=complex)  # column j: symbol a[n - 6 + j]
    for l in range(FF_TAPS):
        for k in range(MAX_TAPS):
            h[l, l - k + BAND] = cd[k]
    psi = np.linalg.inv(np.eye(width) + h.conj().T @ h / s2)
    unit = np.zeros(MAX_TAPS)
    unit[BAND] = 1.0
    sol = np.linalg.solve(psi[:MAX_TAPS, :MAX_TAPS], unit)
    target = np.zeros(width, dtype=complex)
    target[:MAX_TAPS] = sol / sol[BAND]
    f = np.linalg.solve(h @ h.conj().T + s2 * np.eye(FF_TAPS), h @ target)
    return f * OUT_SCALE


def lead_energy(b):
    b = np.asarray(b, dtype=complex)
    total = float(np.sum(np.abs(b) ** 2))
    return float(np.sum(np.abs(b[:2]) ** 2)) / total if total > 0 else 1.0


def max_root(b):
    """Largest root magnitude of b[0] z^6 + ... + b[6]; below 1 for a minimum-phase b."""
    b = np.trim_zeros(np.asarray(b, dtype=complex), "b")
    if len(b) < 2:
        return 0.0
    return float(np.max(np.abs(np.roots(b))))
