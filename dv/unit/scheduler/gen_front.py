#!/usr/bin/env python3

import os
import sys

import numpy as np

import sched_model as M
from pyrmodel import channelizer

NUM_BINS = 64
BIN_RANGE = 1 << 21  # below the AGC's clip at gain code 0
FRAME_CYCLES = 160  # bank frame period of the testbench's FFT source
GAIN = 0


class Plan:
    def __init__(self, carrier, bin_, offset, fn):
        self.carrier = carrier
        self.bin = bin_
        self.offset = offset
        self.fn = fn
        self.change = None  # (frame, slot, enable, bin, offset): commit written at that FRAME_NOW


def case_disable():
    """A bin change in a disabling commit, with and without an early frame move, beside a
    plain disable and a carrier that stays on the new bin throughout."""
    plans = [Plan(5, 9, 100, 200), Plan(12, 23, 600, 300), Plan(30, 41, 1300, 400), Plan(19, 50, 2000, 500)]
    plans[0].change = (200, 4, 0, 23, 100)
    plans[2].change = (400, 4, 0, 41, 1300)
    plans[3].change = (500, 4, 0, 23, 1400)
    return plans, 3600


CASES = {"disable": case_disable}


def run(name, outdir):
    rng = np.random.default_rng(1401)
    plans, frames = CASES[name]()
    bins_i = rng.integers(-BIN_RANGE, BIN_RANGE, size=(frames, NUM_BINS))
    bins_q = rng.integers(-BIN_RANGE, BIN_RANGE, size=(frames, NUM_BINS))
    out_i, out_q, clip = channelizer.integer_agc(bins_i, bins_q, GAIN)
    assert not np.any(clip)

    model = M.SchedulerModel(num_ant=1)
    model.g.enable = 1
    model.g.agc_enable = 0
    model.g.agc_fixed_gain = GAIN
    for p in plans:
        s = model.shadow[p.carrier]
        s.enable, s.bin, s.offset, s.mask, s.fn, s.fload = 1, p.bin, p.offset, 0xFF, p.fn, 1
        assert model.commit(p.carrier, 0), "set-up commit not taken at once"

    # No window opens after a disable, so every window of a carrier is expected on its first bin.
    bin_of = {p.carrier: p.bin for p in plans}
    pending = {p.carrier: p.change for p in plans if p.change}
    windows = []
    for m in range(frames):
        for c in range(M.NUM_CARRIERS):
            entry = m * M.NUM_CARRIERS + c
            cycle = m * FRAME_CYCLES + c
            b = bin_of.get(c, 0)
            ev = model.word(entry, cycle, c, [(int(out_i[m, b]), int(out_q[m, b]))], 0, cycle)
            for buffer in ev["closes"]:
                model.release(buffer, c)
            change = pending.get(c)
            if change and ev["frame_now"] == (change[0], change[1]):
                s = model.shadow[c]
                s.enable, s.bin, s.offset, s.fload = change[2], change[3], change[4], 0
                model.commit(c, cycle)
                del pending[c]
    assert not pending, f"commits not written: {pending}"

    jobs = model.jobs
    for p in plans:
        if p.change:
            last = [(w["frame"], w["slot"]) for w in jobs if w["carrier"] == p.carrier][-1]
            assert last == (p.change[0], 7), f"carrier {p.carrier}: last window {last}"
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "bins.hex"), "w") as f:
        for m in range(frames):
            for b in range(NUM_BINS):
                f.write(f"{(int(bins_q[m, b]) & 0xFFFFFF) << 24 | (int(bins_i[m, b]) & 0xFFFFFF):012x}\n")
    with open(os.path.join(outdir, "plan.txt"), "w") as f:
        f.write(f"frames {frames} {FRAME_CYCLES}\n")
        f.write(f"global {model.g.win_pre} {model.g.win_len} {model.g.guard} {GAIN}\n")
        for p in plans:
            f.write(f"carrier {p.carrier} {p.bin} {p.offset} {p.fn}\n")
        for p in plans:
            if p.change:
                f.write(f"change {p.carrier} " + " ".join(str(v) for v in p.change) + "\n")
    with open(os.path.join(outdir, "windows.txt"), "w") as f:
        for w in jobs:
            m0 = w["first"] // M.NUM_CARRIERS
            b = bin_of[w["carrier"]]
            samples = " ".join(f"{int(out_i[m0 + k, b])} {int(out_q[m0 + k, b])}" for k in range(w["length"]))
            f.write(f"{w['carrier']} {w['frame']} {w['slot']} {w['length']} {samples}\n")
    print(f"front_{name}: {frames} bank frames, {len(jobs)} windows, counts {model.counts}")


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in CASES:
        sys.exit(f"usage: gen_front.py {{{'|'.join(CASES)}}} OUTDIR")
    run(sys.argv[1], sys.argv[2])


if __name__ == "__main__":
    main()
