"""MON1 phase selector and MON4 space-time combiner (inverse QR-RLS)."""

import math
from dataclasses import dataclass, field

import numpy as np

from . import params as P
from . import prefilter
from .stimulus import GMSK, POINTS
from .sync import derotate


@dataclass
class CombResult:
    z: np.ndarray  # symbol-spaced burst, entry 0 is burst symbol -ZPAD
    c: np.ndarray  # combined channel, L taps
    sigma2: float
    stream: int  # MON1: selected stream, MON4: reference stream
    weights: np.ndarray = None
    h_ref: np.ndarray = None
    trace: dict = field(default_factory=dict)


def symbol_streams(z, mid_start, tables, symbols):
    """x[n] = {z_a(2n), z_a(2n+1)} for burst symbols n, as streams x symbols."""
    first = tables.training_start + tables.num_taps - 1
    n_win = z.shape[-1]
    rows = []
    for a in range(z.shape[0]):
        for p in range(2):
            idx = mid_start + p + 2 * (np.asarray(symbols) - first)
            ok = (idx >= 0) & (idx < n_win)
            row = np.zeros(len(symbols), dtype=complex)
            row[ok] = z[a, idx[ok]]
            rows.append(row)
    return np.array(rows)


def burst_symbols(tables):
    return np.arange(-P.ZPAD, tables.burst_length + P.ZPAD)


def training_points(tables, tsc):
    return np.where(tables.midambles[tsc] > 0, 0, 4)


def slice_point(value, modulation):
    if modulation == GMSK:
        return 0 if np.real(value) >= 0 else 4
    return int(np.round(np.angle(value) / (np.pi / 4))) % 8


# MON1
def select(samples, sync, chan, tables, cfg):
    """Stronger T/2 phase of antenna 0, with its LS channel and residual power."""
    energy = np.sum(np.abs(chan.h[:2]) ** 2, axis=1)
    stream = int(np.argmax(energy))
    z = derotate(samples, sync.modulation)
    x = symbol_streams(z[:1], sync.mid_start, tables, burst_symbols(tables))
    return CombResult(z=x[stream].copy(), c=chan.h[stream].copy(), sigma2=float(chan.noise[stream]), stream=stream)


# MON4
class InverseQrRls:
    """Inverse QR-RLS with a lower-triangular factor of the inverse correlation matrix."""

    def __init__(self, size, lam, delta):
        self.lam = float(lam)
        self.factor = np.eye(size, dtype=complex) / math.sqrt(delta)
        self.w = np.zeros(size, dtype=complex)
        self.min_gamma = 1.0
        self.min_diag = float("inf")
        self.updates = 0
        self.errors = []

    def weights(self):
        return self.w.copy()

    def output(self, x):
        return np.vdot(self.w, x)

    def update(self, x, d):
        """One update with input x and reference d; returns the a priori error."""
        m = len(x)
        scale = 1.0 / math.sqrt(self.lam)
        low = self.factor * scale
        a = scale * (np.conj(x) @ self.factor)  # row u^H P^{1/2} / sqrt(lambda)
        g = 1.0
        lead = np.zeros(m, dtype=complex)
        # Annihilate from the last column so the factor stays lower triangular.
        for j in range(m - 1, -1, -1):
            g_new = g + abs(a[j]) ** 2
            c = math.sqrt(g / g_new)
            s = a[j] / math.sqrt(g_new)
            col = low[:, j].copy()
            low[:, j] = c * col - s * lead
            lead = c * lead + np.conj(s) * col
            g = g_new
        gamma = 1.0 / g
        gain = lead / math.sqrt(g)
        err = d - np.vdot(self.w, x)
        self.w = self.w + gain * np.conj(err)
        self.factor = low
        self.min_gamma = min(self.min_gamma, gamma)
        diag = np.diag(low)
        self.min_diag = min(self.min_diag, float(np.min(np.real(diag))))
        assert np.max(np.abs(np.imag(diag))) <= 1e-9 * max(1.0, float(np.max(np.abs(diag))))
        assert 0.0 < gamma <= 1.0
        self.updates += 1
        self.errors.append(abs(err) ** 2)
        return err


@dataclass(frozen=True)
class RlsFormats:
    """Word formats of the recursion as (bits, fraction bits), signed unless noted."""

    factor: tuple = (20, 14)  # L, lead vector l and gain k
    b: tuple = (18, 10)  # b = (x / 2^E)^H L
    h: tuple = (34, 16)  # prefix sums of |b|^2, unsigned
    t: tuple = (34, 18)  # prefix sums of conj(b) L
    rotation: tuple = (18, 16)  # c and s, with lambda^-1/2
    root: int = 17  # fraction bits of the rsqrt mantissa in (1/2, 1)
    error: tuple = (18, 12)  # e / 2^E
    weight: tuple = (22, 18)  # weights inside
    weight_out: tuple = (20, 16)  # weights at the port
    lambda_root: tuple = (17, 16)  # lambda^-1/2, unsigned


def _fix(value, fmt, unsigned=False):
    """Round half up to fmt = (bits, fraction) and saturate, part by part."""
    bits, frac = fmt
    scale = float(1 << frac)
    top = float((1 << (bits - 1)) - 1) if not unsigned else float((1 << bits) - 1)
    low = -top - 1.0 if not unsigned else 0.0

    def one(v):
        return np.clip(np.floor(v * scale + 0.5), low, top) / scale

    v = np.asarray(value)
    if np.iscomplexobj(v):
        return one(v.real) + 1j * one(v.imag)
    return one(v)


def _rsqrt(value, frac):
    """1/sqrt(value) as y 2^(8 - k) with the mantissa y rounded to frac bits."""
    code = max(int(round(value * 65536.0)), 1)
    k = (code.bit_length() - 1) // 2
    y = min(math.floor(2.0 ** (k - 8) / math.sqrt(value) * (1 << frac) + 0.5), (1 << frac) - 1)
    return y / float(1 << frac) * 2.0 ** (8 - k), k


class FixedQrRls:
    """The recursion in the fixed-point formats of the combiner recursion document.

    Inputs are integers in ch_iq_t units. Every burst is normalized by the block exponent E
    of its training power, the factor starts at (delta P)^-1/2 in those units, and every
    named word is rounded half up and saturated to its format.
    """

    def __init__(self, size, lam, power, formats=None):
        self.fmt = formats or RlsFormats()
        self.size = size
        self.lam = float(lam)
        y, k = _rsqrt(2.0 * max(float(power), 1.0) / 65536.0, self.fmt.root)
        self.exp = k
        diag = _fix(16.0 * y * 2.0 ** (k - 8), self.fmt.factor)
        self.factor = np.eye(size, dtype=complex) * diag
        self.ilam = _fix(1.0 / math.sqrt(self.lam), self.fmt.lambda_root, unsigned=True)
        self.w = np.zeros(size, dtype=complex)
        self.min_gamma = 1.0
        self.min_diag = float("inf")
        self.updates = 0
        self.errors = []

    def weights(self):
        return _fix(self.w, self.fmt.weight_out)

    def output(self, x):
        return np.vdot(self.weights(), x)

    def update(self, x, d):
        f = self.fmt
        m = self.size
        x = _fix(np.asarray(x, dtype=complex), (16, 0))
        d = complex(_fix(complex(d), (16, 0)))
        xn = x * 2.0 ** -self.exp
        low = self.factor
        b = _fix(np.conj(xn) @ low, f.b)
        bb = _fix(np.abs(b) ** 2, (2 * f.b[0], f.h[1]), unsigned=True)
        bl = _fix(np.conj(b)[None, :] * low, (2 * f.t[0], f.t[1]))

        # Prefix sums and roots from the last column down
        h = np.zeros(m + 1)
        t = np.zeros((m, m + 1), dtype=complex)
        h[m] = self.lam
        top_h = float((1 << f.h[0]) - 1) / (1 << f.h[1])
        for j in range(m - 1, -1, -1):
            h[j] = min(h[j + 1] + bb[j], top_h)
            t[:, j] = _fix(t[:, j + 1] + bl[:, j], f.t)
        roots = [_rsqrt(h[j], f.root)[0] for j in range(m)]
        lead = np.zeros((m, m + 1), dtype=complex)
        for j in range(m):
            lead[:, j] = _fix(roots[j] * t[:, j], f.factor)

        new = np.zeros_like(low)
        for j in range(m - 1, -1, -1):
            c = _fix(roots[j] * math.sqrt(h[j + 1]) * self.ilam, f.rotation)
            s = _fix(roots[j] * b[j] * self.ilam, f.rotation)
            new[:, j] = _fix(c * low[:, j] - s * lead[:, j + 1], f.factor)
        new = np.tril(new)
        gain = _fix(roots[0] * lead[:, 0], f.factor)

        # A priori error against the held weights, then the weight step
        err = complex(d) - np.vdot(self.w, x)
        en = _fix(err * 2.0 ** -self.exp, f.error)
        self.w = _fix(self.w + _fix(gain * np.conj(en), f.weight), f.weight)
        self.factor = new
        gamma = self.lam / h[0]
        self.min_gamma = min(self.min_gamma, gamma)
        self.min_diag = min(self.min_diag, float(np.min(np.real(np.diag(new)))))
        assert np.all(np.imag(np.diag(new)) == 0.0)
        assert 0.0 < gamma <= 1.0
        self.updates += 1
        self.errors.append(abs(err) ** 2)
        return err


COV_LOADING = 0.25  # diagonal loading of the residual covariance, times its mean diagonal


def reference_channel(h, cov, mode):
    """Channel the combiner output is trained to, and the stream it came from."""
    energy = np.sum(np.abs(h) ** 2, axis=1)
    raw = int(np.argmax(energy))
    if mode == "raw":
        return h[raw].copy(), raw
    # Whiten with the residual covariance (diagonal loading keeps it definite).
    load = COV_LOADING * float(np.real(np.trace(cov))) / len(cov) + 1e-30
    chol = np.linalg.cholesky(cov + load * np.eye(len(cov)))
    hw = np.linalg.solve(chol, h)
    if mode == "whitened":
        wstream = int(np.argmax(np.sum(np.abs(hw) ** 2, axis=1)))
        ref = hw[wstream]
    elif mode == "power":
        # Two power iterations toward the dominant whitened direction, started
        # from the strongest whitened stream.
        wstream = int(np.argmax(np.sum(np.abs(hw) ** 2, axis=1)))
        ref = hw[wstream]
        for _ in range(2):
            ref = (hw @ ref.conj()).conj() @ hw
            ref = ref / max(float(np.linalg.norm(ref)), 1e-30)
        k = int(np.argmax(np.abs(ref)))
        ref = ref * np.exp(-1j * np.angle(ref[k]))
    elif mode == "eigen":
        _, _, vh = np.linalg.svd(hw, full_matrices=False)
        ref = vh[0].copy()
        wstream = raw
        # Phase of the strongest tap is set real so the reference is repeatable.
        k = int(np.argmax(np.abs(ref)))
        ref = ref * np.exp(-1j * np.angle(ref[k]))
    else:
        raise ValueError(mode)
    ref = ref * math.sqrt(energy[raw] / max(float(np.sum(np.abs(ref) ** 2)), 1e-30))
    return ref, wstream


def _dfe_pass(rls, xs, c, pf, known, steps, modulation, delay, trace):
    """Decision-directed pass in processing order.

    xs[i] is the input whose newest symbol is decision i. z is formed a priori, the
    DFE decides symbol i once z[i + taps - 1] exists, and the update for xs[i] is
    applied then, 'delay' steps after its z was formed.
    """
    L = len(c)
    taps = len(pf.f)
    fc = np.conj(pf.f)
    zs = np.zeros(len(xs), dtype=complex)
    decided = list(known)  # most recent first
    out = []
    for i in range(steps + delay):
        if i < len(xs):
            zs[i] = rls.output(xs[i])
        j = i - delay
        if j < 0:
            continue
        seg = zs[j : j + taps]
        if len(seg) < taps:
            seg = np.concatenate([seg, np.zeros(taps - len(seg))])
        y = np.dot(fc, seg)
        fb = sum(pf.b[k] * POINTS[decided[k - 1]] for k in range(1, L))
        point = slice_point((y - fb) / pf.b[0], modulation)
        decided.insert(0, point)
        out.append(point)
        d = sum(c[k] * POINTS[decided[k]] for k in range(L))
        err = rls.update(xs[j], d)
        trace.setdefault("dd_error", []).append(abs(err) ** 2)
    return out


def combine(samples, sync, chan, tables, cfg):
    """Train on the midamble, run both halves decision-directed, recombine."""
    L = tables.num_taps
    t0 = tables.training_start
    mod = sync.modulation
    z = derotate(samples, mod)
    ant = samples.shape[0]
    size = 2 * ant
    h = chan.h[:size]
    h_ref, ref_stream = reference_channel(h, chan.covariance[:size, :size], cfg.comb_reference)

    train_pts = training_points(tables, sync.tsc)
    burst_pts = np.full(tables.burst_length, -1)
    burst_pts[t0 : t0 + P.MIDAMBLE_LEN] = train_pts

    first = t0 + L - 1
    train_syms = np.arange(first, t0 + P.MIDAMBLE_LEN)
    x_train = symbol_streams(z, sync.mid_start, tables, train_syms)
    power = float(np.mean(np.abs(x_train) ** 2)) + 1e-30
    if getattr(cfg, "comb_fixed_point", False):
        # The recursion's own formats assume delta = 2^-7 and the power as the stage rounds it.
        assert cfg.rls_delta == 2.0**-7
        rls = FixedQrRls(size, cfg.glob.lam, max(1, int(power + 0.5)))
    else:
        rls = InverseQrRls(size, cfg.glob.lam, cfg.rls_delta * power)
    trace = {}

    # TRAINING
    for i, n in enumerate(train_syms):
        d = sum(h_ref[k] * POINTS[burst_pts[n - k]] for k in range(L))
        rls.update(x_train[:, i], d)
    w_train = rls.weights()
    c_train = w_train.conj() @ h
    z_train = w_train.conj() @ x_train
    a_mat = np.array([[POINTS[burst_pts[n - k]] for k in range(L)] for n in train_syms])
    dof = max(len(train_syms) - L, 1)
    s2_train = float(np.sum(np.abs(z_train - a_mat @ c_train) ** 2)) / dof
    trace["w_train"] = w_train

    # DECISION-DIRECTED HALVES
    if cfg.comb_decision_directed:
        delay = P.FF_TAPS - 1 + cfg.comb_update_delay
        right_first = t0 + P.MIDAMBLE_LEN
        right_steps = tables.burst_length - right_first
        pf_right = prefilter.design(c_train, s2_train)
        xs = symbol_streams(z, sync.mid_start, tables, np.arange(right_first, right_first + right_steps + delay))
        known = [int(burst_pts[t0 + P.MIDAMBLE_LEN - 1 - k]) for k in range(L)]
        _dfe_pass(rls, list(xs.T), c_train, pf_right, known, right_steps, mod, delay, trace)

        c_rev = prefilter.reverse_channel(c_train)
        pf_left = prefilter.design(c_rev, s2_train)
        left_steps = t0
        newest = np.arange(t0 - 1, t0 - 1 - left_steps - delay, -1) + L - 1
        xs = symbol_streams(z, sync.mid_start, tables, newest)
        known = [int(burst_pts[t0 + k]) for k in range(L)]
        _dfe_pass(rls, list(xs.T), c_rev, pf_left, known, left_steps, mod, delay, trace)

    # RECOMBINATION
    w = rls.weights()
    x_all = symbol_streams(z, sync.mid_start, tables, burst_symbols(tables))
    zbuf = w.conj() @ x_all
    c = w.conj() @ h
    z_tr = zbuf[train_syms + P.ZPAD]
    sigma2 = float(np.sum(np.abs(z_tr - a_mat @ c) ** 2)) / dof
    trace["min_gamma"] = rls.min_gamma
    trace["min_diag"] = rls.min_diag
    trace["updates"] = rls.updates
    trace["errors"] = list(rls.errors)
    return CombResult(z=zbuf, c=c, sigma2=sigma2, stream=ref_stream, weights=w.copy(), h_ref=h_ref, trace=trace)
