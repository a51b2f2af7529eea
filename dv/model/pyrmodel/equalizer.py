"""DDFSE with per-survivor feedback and max-log hypothesis metrics."""

from dataclasses import dataclass

import numpy as np

from .stimulus import GMSK, POINTS


def alphabet(modulation):
    """Constellation points of the trellis states; GMSK state 0 is +1, state 1 is -1."""
    if modulation == GMSK:
        return np.array([0, 4])
    return np.arange(8)


@dataclass
class HalfResult:
    decisions: np.ndarray  # constellation points, processing order
    metrics: np.ndarray  # steps x states, hypothesis metrics, best 0
    errors: np.ndarray  # squared error along the surviving path
    final_metrics: np.ndarray


def ddfse(y, b, known, modulation):
    """Equalize one half in processing order.

    y: prefiltered samples, b: shortened channel (b[0] on the current symbol),
    known: constellation points preceding the first step, most recent first.
    """
    pts = alphabet(modulation)
    sym = POINTS[pts]
    states = len(pts)
    L = len(b)
    steps = len(y)
    hist_len = max(L - 1, 1)

    # Survivor histories hold the symbols behind each state, most recent first.
    known_sym = POINTS[np.asarray(known, dtype=int)]
    start = int(np.argmin(np.abs(sym - known_sym[0])))
    hist = np.tile(known_sym[:hist_len], (states, 1)).astype(complex)
    pm = np.full(states, np.inf)
    pm[start] = 0.0
    tap_b1 = b[1] if L > 1 else 0.0

    back = np.zeros((steps, states), dtype=int)
    hyp = np.zeros((steps, states))
    branch_err = np.zeros((steps, states, states))

    def branch(n, pm_now, hist_now):
        # Feedback of taps 2 .. L-1 from each state's own survivor.
        tail = np.zeros(states, dtype=complex)
        for k in range(2, L):
            tail += b[k] * hist_now[:, k - 1]
        prev = hist_now[:, 0]
        pred = b[0] * sym[None, :] + (tap_b1 * prev + tail)[:, None]  # from state, to input
        return np.abs(y[n] - pred) ** 2

    bm = branch(0, pm, hist)
    for n in range(steps):
        total = pm[:, None] + bm
        best_from = np.argmin(total, axis=0)
        new_pm = total[best_from, np.arange(states)]
        branch_err[n] = bm
        back[n] = best_from
        new_hist = np.empty_like(hist)
        new_hist[:, 1:] = hist[best_from, :-1]
        new_hist[:, 0] = sym
        hist = new_hist
        new_pm = new_pm - np.min(new_pm)
        pm = new_pm

        # Hypothesis metric of symbol n: best branch leaving each state at step n+1.
        if n + 1 < steps:
            bm = branch(n + 1, pm, hist)
            leave = np.min(pm[:, None] + bm, axis=1)
        else:
            leave = pm.copy()
        hyp[n] = leave - np.min(leave)

    # Trace back from the best end state.
    state = int(np.argmin(pm))
    path = np.zeros(steps, dtype=int)
    errs = np.zeros(steps)
    for n in range(steps - 1, -1, -1):
        path[n] = state
        prev = back[n, state]
        errs[n] = branch_err[n, prev, state]
        state = prev

    # Soft output relative to the decided path, a competitor the look-ahead prefers clamped to 0.
    hyp = np.maximum(0.0, hyp - hyp[np.arange(steps), path][:, None])
    return HalfResult(decisions=pts[path], metrics=hyp, errors=errs, final_metrics=pm)
