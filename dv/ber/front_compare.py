#!/usr/bin/env python3
"""Loaded bursts of a top-level run against the model's windows, burst by burst.

usage: front_compare.py CASEDIR [SEGMENT]

CASEDIR holds tap.txt from the back-end tap and segN_windows.pkl from the
generator's --windows option. For every job the tap saw, we compare the sync
decision, the loaded samples (the window derotated by the block's modulation, at
the positions its mid_start gives, zero outside the slot's guard strobes) and the
channel estimate with the model's.
Where the sync decision is the same, the later stages are compared as the
back-end tap comparison does it, each on the block's own input to that stage.
"""

import os
import pickle
import sys
from types import SimpleNamespace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_ber  # noqa: E402
from gen_ber import GC  # noqa: E402
from pyrmodel import params as P  # noqa: E402
from pyrmodel.stimulus import GMSK, PSK8  # noqa: E402
from pyrmodel.tables import Tables  # noqa: E402


def read_tap(path):
    loads = {}
    with open(path) as f:
        for line in f:
            parts = line.split()
            # A run that is cut leaves its last line unfinished.
            if not parts or not all(x.lstrip("-").isalnum() for x in parts[1:]):
                continue
            if parts[0] == "w":
                j, addr = int(parts[1]), int(parts[2])
                v = [int(x) for x in parts[3:]]
                entry = loads.setdefault(j, {"buf": np.zeros((GC.MAX_ANT, 2, GC.ZLEN), dtype=complex),
                                             "written": np.zeros((2, GC.ZLEN), dtype=bool)})
                for a in range(len(v) // 2):
                    entry["buf"][a, addr >> 8, addr & 0xFF] = v[2 * a] + 1j * v[2 * a + 1]
                entry["written"][addr >> 8, addr & 0xFF] = True
            elif parts[0] == "j":
                entry = loads.setdefault(int(parts[1]), {"buf": np.zeros((GC.MAX_ANT, 2, GC.ZLEN), dtype=complex),
                                                         "written": np.zeros((2, GC.ZLEN), dtype=bool)})
                entry["job"] = [int(x) for x in parts[2:]]
            elif parts[0] == "h":
                loads[int(parts[1])]["chan"] = gen_ber.chan_codes(int(parts[2], 16))
    return loads


def derotated(window, modulation):
    theta = GC.ROTATION["8psk" if modulation else "gmsk"]
    k = np.arange(window.shape[1])
    return window * np.exp(-0.5j * theta * k)[None, :]


def main():
    if len(sys.argv) < 2:
        raise SystemExit(__doc__)
    casedir = sys.argv[1]
    segment = int(sys.argv[2]) if len(sys.argv) > 2 else 0
    with open(os.path.join(casedir, f"seg{segment}_windows.pkl"), "rb") as f:
        model = {(w["carrier"], w["frame"], w["slot"]): w for w in pickle.load(f)}
    loads = read_tap(os.path.join(casedir, "tap.txt"))
    stages = gen_ber.read_stages_from(os.path.join(casedir, "tap.txt"))
    truths = gen_ber.expected_truth(casedir)
    tables = Tables()
    burst_index = {j: n for n, j in enumerate(j for j in sorted(loads) if "job" in loads[j] and loads[j]["job"][3] == 0)}
    rows = []
    print("job carrier frame slot | block nb mod tsc mid | model nb mod tsc mid start | samples: compared, "
          "differing, max |d|, d/s dB | taps d/h dB (12-bit LSB)")
    totals = dict(jobs=0, same_sync=0, exact=0, samples=0, differing=0)
    for j in sorted(loads):
        if "job" not in loads[j]:
            continue
        carrier, frame, slot, no_burst, modulation, tsc, mid_start, _bank, num_taps = loads[j]["job"]
        w = model.get((carrier, frame, slot))
        if w is None:
            print(f"{j:3d} {carrier:7d} {frame:5d} {slot:4d} | no model window")
            continue
        totals["jobs"] += 1
        same = (no_burst, modulation, tsc, mid_start) == (int(w["no_burst"]), w["modulation"], w["tsc"], w["mid_start"])
        totals["same_sync"] += int(same)
        text = (f"{j:3d} {carrier:7d} {frame:5d} {slot:4d} | {no_burst:2d} {modulation:3d} {tsc:3d} {mid_start:3d} "
                f"| {int(w['no_burst']):2d} {w['modulation']:3d} {w['tsc']:3d} {w['mid_start']:3d} {w['start']:5d} |")
        if no_burst:
            print(text)
            continue

        # Loaded samples against the model's window at the block's own positions
        taps = GC.MAX_TAPS if num_taps == 0 else num_taps
        samples = w["samples"]
        ants = samples.shape[0]
        z = derotated(samples, modulation)
        z[:, : max(w["guard_open"], 0)] = 0
        z[:, max(w["guard_close"], 0) :] = 0
        block, ref = [], []
        for p in range(2):
            for e in range(GC.ZLEN):
                pos = mid_start - 2 * (taps - 1) + 2 * (e - GC.ZPAD - tables.training_start) + p
                if loads[j]["written"][p, e] and 0 <= pos < samples.shape[1]:
                    block.append(loads[j]["buf"][:ants, p, e] / GC.CH_SCALE)
                    ref.append(z[:, pos])
        block, ref = np.array(block), np.array(ref)
        diff = np.abs(block - ref)
        count = diff.size
        # The derotator rounds to the loaded samples' fraction bits, the model does not.
        differing = int(np.count_nonzero(diff > 1.0 / GC.CH_SCALE))
        totals["samples"] += count
        totals["differing"] += differing
        totals["exact"] += int(differing == 0)
        ratio = 10.0 * np.log10(max(np.mean(diff ** 2), 1e-12) / max(np.mean(np.abs(ref) ** 2), 1e-12))
        text += f" {count:5d} {differing:5d} {diff.max():6.1f} {ratio:7.1f} |"

        # Channel estimate, 3 fraction bits on the 12-bit scale
        if "chan" in loads[j] and "h" in w and same:
            h_block = loads[j]["chan"]["h"][: 2 * ants, :taps] / GC.CH_SCALE
            h_model = w["h"][: 2 * ants, :taps]
            err = np.sum(np.abs(h_block - h_model) ** 2) / max(np.sum(np.abs(h_model) ** 2), 1e-12)
            text += f" {10.0 * np.log10(max(err, 1e-12)):6.1f}"
        print(text)

        # Later stages on the block's own inputs
        if same and "z" in w and j in stages and "c" in stages[j]:
            e = dict(stages[j])
            e["d"] = stages.get(burst_index[j], {}).get("d", {})
            mod = PSK8 if modulation else GMSK
            sres = SimpleNamespace(tsc=tsc, modulation=mod, mid_start=mid_start)
            cfg = P.ReceiverConfig(antennas=ants, combiner="rls" if ants > 1 else "select")
            # The block's combiner output carries the loaded samples' 3 fraction bits.
            comb = SimpleNamespace(z=w["z"] * GC.CH_SCALE, c=w["c"] * GC.CH_SCALE,
                                   sigma2=w["sigma2"] * GC.CH_SCALE**2)
            model_out = gen_ber.back_end(comb.z, comb.c, comb.sigma2, sres, tables, cfg)
            row = gen_ber.compare(e, comb, model_out, sres, tables, cfg)
            truth = truths.get((carrier, frame, slot), (None, None))[0]
            if truth is not None and len(truth) == len(model_out["bits"]) and len(row["rtl_bits"]) == len(truth):
                rows.append((j, carrier, frame, slot, mod, int(np.sum(row["rtl_bits"] != truth)),
                             int(np.sum(model_out["bits"] != truth)), int(np.sum(row["on_z"] != truth)),
                             int(np.sum(row["on_y"] != truth)), row["z"], row["c"], row["b"], row["y"],
                             w["stream"], e["stream"], np.linalg.norm(e["c"]) / max(np.linalg.norm(comb.c), 1e-12),
                             row["first"]))
    print()
    print("job carrier frame slot mod | block err model err | model on block z, c | model on block y, b | "
          "z dev c dev b dev y dev | stream model block | |c| block/model | decisions apart")
    sums = np.zeros(4, dtype=int)
    for r in rows:
        sums += np.array(r[5:9])
        print("{:3d} {:7d} {:7d} {:4d} {:4s} | {:9d} {:9d} | {:19d} | {:19d} | {:5.0e} {:5.0e} {:5.0e} {:5.0e} | {:12d} {:5d} | {:16.3f} | {}".format(*r))
    print(f"bit errors over {len(rows)} bursts: block {sums[0]}, model {sums[1]}, model back end on the block's z and c "
          f"{sums[2]}, model equalizer on the block's y and b {sums[3]}")
    print(f"jobs {totals['jobs']}, sync decision and mid_start equal on {totals['same_sync']}, loaded samples "
          f"equal to the derotator's rounding on {totals['exact']}, {totals['differing']} of {totals['samples']} sample "
          f"values apart")


if __name__ == "__main__":
    main()
