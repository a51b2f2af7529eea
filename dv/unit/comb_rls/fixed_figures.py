#!/usr/bin/env python3
"""Fixed-point recursion against double precision on the two-wave case of the combiner.

usage: fixed_figures.py [BURSTS [SEED [LAMBDA]]], LAMBDA as the register code (0 is 1.0)

Every burst is run twice from the same generator state, once with the double-precision
recursion and once with the model's fixed-point recursion, so the differences are paired.
"""

import dataclasses
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "combiner"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import gen_combiner as G  # noqa: E402
import two_wave_figures as F  # noqa: E402
from pyrmodel import measure  # noqa: E402
from pyrmodel import params as P  # noqa: E402
from pyrmodel.stimulus import GMSK, PSK8  # noqa: E402

SNRS = (10.0, 20.0, 30.0)
WINDOWS = ((0, 4), (4, 10), (10, 20), (20, 40), (40, 80), (80, 200))


DOUBLE_CONFIG = P.ReceiverConfig


@dataclasses.dataclass
class FixedConfig(DOUBLE_CONFIG):
    comb_fixed_point: bool = True


def run(rng_state, banks, modulation, snr_db, index, lambda_code, fixed):
    rng = np.random.default_rng()
    rng.bit_generator.state = rng_state
    P.ReceiverConfig = FixedConfig if fixed else DOUBLE_CONFIG
    try:
        return F.two_wave_job(rng, banks, modulation, snr_db, index, lambda_code), rng
    except G.NoWindow:
        return None, rng
    finally:
        P.ReceiverConfig = DOUBLE_CONFIG


def window_power(errors):
    e = np.asarray(errors)
    return [float(np.mean(e[a:b])) if len(e) > a else float("nan") for a, b in WINDOWS]


def main():
    bursts = int(sys.argv[1]) if len(sys.argv) > 1 else 32
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 5301
    lambda_code = int(sys.argv[3], 0) if len(sys.argv) > 3 else G.LAMBDA_ONE
    rng = np.random.default_rng(seed)
    banks = G.Banks()

    print("lambda code {:04x}, {} bursts a cell".format(lambda_code, bursts))
    print("modulation SNR bursts float_loss_dB fixed_loss_dB difference_dB ci_dB worst_dB")
    mse = {}
    patterns = {"float": {a: [] for a in F.ANGLES}, "fixed": {a: [] for a in F.ANGLES}}
    for modulation in (GMSK, PSK8):
        for snr_db in SNRS:
            rows = []
            mse[(modulation, snr_db)] = ([], [])
            for index in range(bursts):
                state = rng.bit_generator.state
                ref, after = run(state, banks, modulation, snr_db, index, lambda_code, False)
                fix, _ = run(state, banks, modulation, snr_db, index, lambda_code, True)
                rng = after
                if ref is None or fix is None:
                    continue
                loss_ref = ref["sinr"]["wiener"] - ref["sinr"]["model"]
                loss_fix = fix["sinr"]["wiener"] - fix["sinr"]["model"]
                rows.append((loss_ref, loss_fix, loss_fix - loss_ref))
                mse[(modulation, snr_db)][0].append(window_power(ref["comb"].trace["errors"]))
                mse[(modulation, snr_db)][1].append(window_power(fix["comb"].trace["errors"]))
                if modulation == GMSK and snr_db == 20.0:
                    h_des = F.desired_response(ref)
                    for name, job in (("float", ref), ("fixed", fix)):
                        w = job["comb"].weights
                        zero = F.pattern(w, h_des, 0.0)
                        for a in F.ANGLES:
                            patterns[name][a].append(F.pattern(w, h_des, a) / zero)
            r = np.array(rows)
            diff, ci = F.interval(r[:, 2])
            print("{} {:4.0f} {:4d} {:6.3f} {:6.3f} {:6.3f} {:5.3f} {:6.3f}".format(
                modulation, snr_db, len(r), np.mean(r[:, 0]), np.mean(r[:, 1]), diff, ci,
                np.max(r[:, 2])))

    print()
    print("A priori error power by update window, dB re 1 LSB^2, float / fixed")
    print("modulation SNR " + " ".join("{}-{}".format(a + 1, b) for a, b in WINDOWS))
    for (modulation, snr_db), (ref, fix) in mse.items():
        cells = []
        for k in range(len(WINDOWS)):
            a = measure.db(float(np.nanmean([v[k] for v in ref])))
            b = measure.db(float(np.nanmean([v[k] for v in fix])))
            cells.append("{:.2f}/{:.2f}".format(a, b))
        print("{} {:4.0f} {}".format(modulation, snr_db, " ".join(cells)))

    print()
    print("Beam pattern, GMSK at 20 dB, final weights, mean over bursts, dB against 0 deg")
    print("angle float fixed")
    for a in F.ANGLES:
        print("{:4d} {:7.2f} {:7.2f}".format(a, measure.db(float(np.mean(patterns["float"][a]))),
                                              measure.db(float(np.mean(patterns["fixed"][a])))))


if __name__ == "__main__":
    main()
