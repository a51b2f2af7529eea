#!/usr/bin/env python3
"""Flat-channel 8PSK BER of the model and the block against AWGN theory and the loss budget.

usage: budget.py SUMMARY MODEL_DB BLOCK_DB CASEDIR...
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_ber as GB  # noqa: E402

BOOTSTRAP = 400
CONFIDENCE = 1.96  # a figure fails only when it is over its limit at 95% confidence


def flat_points(casedirs):
    points = []
    for d in casedirs:
        if not os.path.exists(os.path.join(d, "truth.json")):
            continue
        p = GB.Point(d)
        if (p.scene, p.modulation) != ("flat", GB.PSK8):
            continue
        same = [q for q in points if q.ebn0 == p.ebn0]
        if same:
            same[0].merge(p)
        else:
            points.append(p)
    return sorted(points, key=lambda p: p.ebn0)


def main():
    if len(sys.argv) < 5:
        raise SystemExit(__doc__)
    summary = sys.argv[1]
    limits = {"model": float(sys.argv[2]), "block": float(sys.argv[3])}
    points = flat_points(sys.argv[4:])
    theory = GB.theory_crossing()
    rng = np.random.default_rng(5)
    lines = []
    failed = []
    if len(points) < 2:
        failed.append("fewer than two flat 8PSK points")
    for which, limit in limits.items():
        if len(points) < 2:
            break
        ebn0 = [p.ebn0 for p in points]
        at, _ = GB.crossing(ebn0, [p.ber(which) for p in points])
        spread = []
        for _ in range(BOOTSTRAP):
            picks = [rng.integers(0, p.bursts, p.bursts) for p in points]
            value, _ = GB.crossing(ebn0, [p.ber(which, s) for p, s in zip(points, picks)])
            if value is not None:
                spread.append(value)
        if at is None or len(spread) < BOOTSTRAP // 2:
            failed.append("{}: BER does not cross {:.0e} on the flat channel".format(which, GB.TARGET))
            continue
        std = float(np.std(spread))
        over = at - theory
        verdict = "met" if over - CONFIDENCE * std <= limit else "EXCEEDED"
        lines.append("flat 8psk {}: {:.2f} dB at {:.0e}, {:+.2f} dB over theory (std {:.2f} dB), budget {:.2f} dB: {}".format(
            which, at, GB.TARGET, over, std, limit, verdict))
        if verdict != "met":
            failed.append("{} exceeds its loss budget".format(which))
    lines += ["FAILED: " + text for text in failed]
    print("\n".join(lines))
    with open(summary, "a") as f:
        f.write("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
