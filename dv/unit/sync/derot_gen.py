#!/usr/bin/env python3
"""Vectors of the derotator test: every phase and modulation, full-scale corners and random samples."""

import os
import sys

import numpy as np

import sync_model as model


def main():
    casedir = sys.argv[1]
    os.makedirs(casedir, exist_ok=True)
    rng = np.random.default_rng(5)
    rows = []
    corners = (-2048, -2047, -1, 0, 1, 2047)
    for mod in range(2):
        for index in range(32):
            for i in corners:
                for q in corners:
                    rows.append((mod, index, i, q))
    for _ in range(4000):
        rows.append((int(rng.integers(2)), int(rng.integers(32)), int(rng.integers(-2048, 2048)),
                     int(rng.integers(-2048, 2048))))
    rng.shuffle(rows)
    with open(os.path.join(casedir, "derot.txt"), "w") as f:
        f.write(f"{len(rows)}\n")
        for mod, index, i, q in rows:
            oi, oq = model.derotate(i, q, index, mod)
            f.write(f"{mod} {index} {i} {q} {int(oi)} {int(oq)}\n")
    print(f"derot: {len(rows)} vectors")
    return 0


if __name__ == "__main__":
    sys.exit(main())
