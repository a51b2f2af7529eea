"""MMSE-DFE feedforward prefilter and the shortened channel for each burst half."""

from dataclasses import dataclass

import numpy as np

from . import params as P


@dataclass
class Prefilter:
    f: np.ndarray  # feedforward taps
    b: np.ndarray  # shortened channel b_0 .. b_{L-1}, b_0 the biased main tap
    sigma2: float  # error power after the prefilter against b
    mmse: float


def design(c, sigma2, taps=P.FF_TAPS):
    """Finite-length MMSE-DFE for z[n] = sum_k c_k a[n-k] + white noise of sigma2.

    Symbols have unit energy. The feedforward filter forms
    y'[n] = sum_l conj(f[l]) z[n + l] over l < taps, and the feedback covers
    a[n-1] .. a[n-L+1], so the response after the filter is minimum phase and
    its taps behind the biased main tap are the feedback taps.
    """
    c = np.asarray(c, dtype=complex)
    L = len(c)
    width = taps + L - 1
    h = np.zeros((taps, width), dtype=complex)  # columns a[n-L+1] .. a[n+taps-1]
    for l in range(taps):
        for k in range(L):
            h[l, l - k + L - 1] = c[k]
    sigma2 = max(float(sigma2), 1e-12 * max(float(np.sum(np.abs(c) ** 2)), 1e-30))
    psi = np.linalg.inv(np.eye(width) + h.conj().T @ h / sigma2)
    psi22 = psi[:L, :L]
    unit = np.zeros(L)
    unit[L - 1] = 1.0
    sol = np.linalg.solve(psi22, unit)
    mmse = 1.0 / np.real(sol[L - 1])
    b_full = np.zeros(width, dtype=complex)
    b_full[:L] = sol * mmse
    f = np.linalg.solve(h @ h.conj().T + sigma2 * np.eye(taps), h @ b_full)
    g = f.conj() @ h  # response to each symbol after the filter
    b = g[:L][::-1].copy()  # b_0 multiplies a[n]
    err = float(np.sum(np.abs(g[L:]) ** 2) + sigma2 * np.sum(np.abs(f) ** 2))
    return Prefilter(f=f, b=b, sigma2=err, mmse=float(mmse))


def reverse_channel(c):
    return np.asarray(c)[::-1].copy()


def filter_right(zbuf, f, symbols):
    """y'[n] = sum_l conj(f[l]) z[n + l] for burst symbols n; zbuf starts at symbol -ZPAD."""
    fc = np.conj(f)
    out = np.empty(len(symbols), dtype=complex)
    for i, n in enumerate(symbols):
        seg = _segment(zbuf, n, n + len(f))
        out[i] = np.dot(fc, seg)
    return out


def filter_left(zbuf, f, symbols, num_taps):
    """Time-reversed filter: y'[n] = sum_l conj(f[l]) z[n + L - 1 - l]."""
    fc = np.conj(f)
    out = np.empty(len(symbols), dtype=complex)
    for i, n in enumerate(symbols):
        top = n + num_taps - 1
        seg = _segment(zbuf, top - len(f) + 1, top + 1)[::-1]
        out[i] = np.dot(fc, seg)
    return out


def _segment(zbuf, lo, hi):
    """zbuf[lo .. hi-1] by burst symbol, zeros outside the buffer."""
    out = np.zeros(hi - lo, dtype=complex)
    for n in range(lo, hi):
        j = n + P.ZPAD
        if 0 <= j < len(zbuf):
            out[n - lo] = zbuf[j]
    return out
