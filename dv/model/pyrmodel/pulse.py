"""Main Laurent pulse of GMSK with BT = 0.3, centred on its peak."""

import math

import numpy as np

BT = 0.3
MEMORY = 4  # frequency pulse length in symbols
GRID = 1024  # points per symbol of the stored pulse
HALF_SPAN = (MEMORY + 1) / 2.0  # support is +-2.5 symbols


def _phase_pulse(t):
    """Phase pulse q(t) over [0, MEMORY], t in symbols, rising from 0 to 1/2."""
    alpha = 2.0 * math.pi * BT / math.sqrt(math.log(2.0))
    fine = np.linspace(-MEMORY / 2.0, MEMORY / 2.0, MEMORY * GRID * 4 + 1)
    qfun = np.vectorize(lambda x: 0.5 * math.erfc(x / math.sqrt(2.0)))
    g = qfun(alpha * (fine - 0.5)) - qfun(alpha * (fine + 0.5))
    q = np.concatenate([[0.0], np.cumsum(0.5 * (g[1:] + g[:-1]) * np.diff(fine))])
    q *= 0.5 / q[-1]
    return np.interp(t - MEMORY / 2.0, fine, q, left=0.0, right=0.5)


def _laurent_c0():
    t = np.arange(0, (MEMORY + 1) * GRID + 1) / GRID

    def s(u):
        out = np.zeros_like(u)
        rise = (u >= 0) & (u <= MEMORY)
        fall = (u > MEMORY) & (u <= 2 * MEMORY)
        out[rise] = np.sin(math.pi * _phase_pulse(u[rise]))
        out[fall] = np.cos(math.pi * _phase_pulse(u[fall] - MEMORY))
        return out

    c0 = np.ones_like(t)
    for i in range(MEMORY):
        c0 *= s(t + i)

    # Unit energy per symbol, so a stream of unit symbols has unit power.
    energy = np.sum(c0**2) / GRID
    return t - HALF_SPAN, c0 / math.sqrt(energy)


_T, _C0 = _laurent_c0()


def c0(t):
    """Pulse value at t symbols from its peak (vectorized)."""
    return np.interp(np.asarray(t, dtype=float), _T, _C0, left=0.0, right=0.0)


def sampled(spacing=0.5, offset=0.0):
    """Samples of the pulse at offset + k * spacing over its support."""
    k0 = math.floor((-HALF_SPAN - offset) / spacing)
    k1 = math.ceil((HALF_SPAN - offset) / spacing)
    k = np.arange(k0, k1 + 1)
    return k, c0(offset + k * spacing)
