#!/usr/bin/env python3

import math
import pathlib
import sys

import numpy as np

from resamp_model import (INDEX_MOD, MAX_ANT, NUM_CARRIERS, RAMP_LIMIT, SLOT_QSYM,
                          ResamplerModel, round_shift)

SEEDS = {"farrow": 11, "loop": 22, "ramp": 33, "late": 44, "reset": 55, "short": 66}
FRAME = 200  # cycles between front-end frames in these tests
STROBE_OFFSET = 120  # strobe of carrier c at frame cycle STROBE_OFFSET + c
TONE_FREQ = 1.0 / 16.0  # cycles per input sample
TONE_AMPLITUDE = 1900
SIGNAL_PEAK = 1700
SIGNAL_TONES = 24
# Interpolation error bounds against ideal band-limited interpolation, dB below
# the signal, for signals within +-BAND of the input rate.
BANDS = {1: (0.125, -50.0), 2: (0.2, -35.0)}
TIMING_TOLERANCE = 3  # 1/256 sample, measurement error of the testbench
CONVERGED = 1  # residual of the loop model once converged, 1/256 sample

ORDER = {"R": 0, "C": 1, "G": 2, "E": 3, "S": 4, "W": 5, "K": 6, "L": 6, "X": 7}


class Scenario:
    def __init__(self, num_ant, seed):
        self.num_ant = num_ant
        self.rng = np.random.default_rng(seed)
        self.events = []
        self.used = {}
        self.tones = {}  # carrier -> (phase, next sample index)
        self.signals = {}  # carrier -> (class, per-antenna [freqs, phases, scale])
        self.signal_index = {}
        self.word_index = {}  # (cycle, carrier) -> signal sample index of the word

    # STIMULUS
    # The testbench drives one word, one strobe and one estimate a cycle, so an
    # estimate that meets another moves to the next free cycle.
    def add(self, cycle, kind, *args):
        self.events.append([int(cycle), kind, [int(a) for a in args]])
        self.used.setdefault(kind, set()).add(int(cycle))

    def free_cycle(self, cycle, kind):
        taken = self.used.get(kind, set())
        while cycle in taken:
            cycle += 1
        return cycle

    def config(self, cycle, gain_shift, ramp_max, guard):
        self.add(cycle, "G", gain_shift, ramp_max, guard)

    def band_signal(self, carrier, cls):
        band = BANDS[cls][0]
        per_ant = []
        for _ in range(MAX_ANT):
            freqs = self.rng.uniform(-band, band, SIGNAL_TONES)
            phases = self.rng.uniform(0, 2 * math.pi, SIGNAL_TONES)
            per_ant.append([freqs, phases, 1.0])
        self.signals[carrier] = (cls, per_ant)
        self.signal_index[carrier] = 0

    def signal_value(self, carrier, antenna, t):
        _cls, per_ant = self.signals[carrier]
        freqs, phases, scale = per_ant[antenna]
        t = np.atleast_1d(np.asarray(t, dtype=float))
        return scale * np.exp(1j * (2 * math.pi * np.outer(t, freqs) + phases)).sum(axis=1)

    def scale_signals(self, length):
        for carrier, (_cls, per_ant) in self.signals.items():
            for a, entry in enumerate(per_ant):
                entry[2] = 1.0
                x = self.signal_value(carrier, a, np.arange(length))
                peak = max(np.abs(x.real).max(), np.abs(x.imag).max())
                entry[2] = SIGNAL_PEAK / peak

    def word(self, cycle, carrier, clipped=None):
        if carrier in self.tones:
            phase, n = self.tones[carrier]
            angle = 2 * math.pi * TONE_FREQ * n + phase
            value = (int(round(TONE_AMPLITUDE * math.cos(angle))),
                     int(round(TONE_AMPLITUDE * math.sin(angle))))
            samples = [value] * MAX_ANT
            self.tones[carrier] = (phase, n + 1)
            clipped = 0 if clipped is None else clipped
        elif carrier in self.signals:
            n = self.signal_index[carrier]
            self.word_index[(int(cycle), carrier)] = n
            samples = []
            for a in range(MAX_ANT):
                x = self.signal_value(carrier, a, [n])[0]
                samples.append((int(round(x.real)), int(round(x.imag))))
            self.signal_index[carrier] = n + 1
        else:
            samples = [tuple(int(v) for v in self.rng.integers(-2048, 2048, 2))
                       for _ in range(MAX_ANT)]
        samples = [s if a < self.num_ant else (0, 0) for a, s in enumerate(samples)]
        if clipped is None:
            clipped = int(self.rng.random() < 0.05)
        self.add(cycle, "W", carrier, clipped, *[v for s in samples for v in s])

    def strobe(self, cycle, carrier, index):
        frame, slot = divmod(index % INDEX_MOD, 8)
        self.add(cycle, "S", carrier, frame, slot, int(self.rng.integers(0, 128)),
                 int(slot == 0))

    def estimate(self, cycle, carrier, index, error):
        frame, slot = divmod(index % INDEX_MOD, 8)
        cycle = self.free_cycle(cycle, "E")
        self.add(cycle, "E", carrier, frame, slot, int(error))
        return cycle

    def check_timing(self, cycle, carrier, target, limit):
        self.add(cycle, "K", carrier, target, limit)

    def check_late(self, cycle):
        self.add(cycle, "L", 0)

    # MODEL RUN
    def run(self, casedir):
        model = ResamplerModel(self.num_ant)
        busy = {e[0] + d for e in self.events if e[1] in "ESRC" for d in range(12)}
        for ev in self.events:
            if ev[1] == "L":
                while ev[0] in busy:
                    ev[0] += 1
        self.events.sort(key=lambda e: (e[0], ORDER[e[1]]))
        ignored = []
        for cycle, kind, args in self.events:
            if kind == "R":
                ignored.append((cycle, cycle + args[0] - 1))
            elif kind == "C":
                ignored.append((cycle, cycle + 1))
        segment = 0
        first_input = {}
        outputs = []
        for ev in self.events:
            cycle, kind, args = ev
            if kind in "RC":
                model.reset()
                segment += 1
                first_input = {}
            elif kind == "G":
                model.config(*args)
            elif kind == "E":
                model.estimate(*args)
            elif kind == "S":
                model.strobe(args[0], args[1], args[2])
            elif kind == "W":
                if any(lo <= cycle <= hi for lo, hi in ignored):
                    continue
                carrier, clipped = args[0], args[1]
                samples = [(args[2 + 2 * a], args[3 + 2 * a]) for a in range(MAX_ANT)]
                first_input.setdefault(carrier, self.word_index.get((cycle, carrier)))
                # Every output carries the frame tag of the word it is made on, which the
                # testbench sets to the low bits of the word's cycle.
                for out in model.word(carrier, clipped, samples):
                    outputs.append((segment, carrier, first_input[carrier]) + out + (cycle % 8,))
            elif kind == "K":
                # Loop model residual at this point, for the record.
                args.append(args[1] - model.carriers[args[0]].applied)
            elif kind == "L":
                args[0] = model.late

        casedir = pathlib.Path(casedir)
        with open(casedir / "stim.txt", "w") as f:
            for cycle, kind, args in self.events:
                f.write(f"{cycle} {kind} {' '.join(str(a) for a in args)}\n")
        errors = {cls: [0.0, 0.0] for cls in BANDS}
        with open(casedir / "expect.txt", "w") as f:
            for seg, carrier, start, clipped, out, time_units, full, tag in outputs:
                cls = 0
                ideal = [0.0] * (2 * MAX_ANT)
                if carrier in self.signals and full and start is not None:
                    cls = self.signals[carrier][0]
                    t = start + time_units / 1040.0
                    for a in range(self.num_ant):
                        x = self.signal_value(carrier, a, [t])[0]
                        ideal[2 * a], ideal[2 * a + 1] = x.real, x.imag
                        got = complex(*out[a])
                        errors[cls][0] += abs(got - x) ** 2
                        errors[cls][1] += abs(x) ** 2
                flat = " ".join(f"{i} {q}" for i, q in out)
                ideal_text = " ".join(f"{v:.4f}" for v in ideal)
                f.write(f"{seg} {carrier} {clipped} {flat} {cls} {ideal_text} {tag}\n")
        with open(casedir / "tones.txt", "w") as f:
            for carrier in sorted(self.tones):
                f.write(f"{carrier} {TONE_FREQ:.10f}\n")
        with open(casedir / "bounds.txt", "w") as f:
            for cls, (_band, bound) in BANDS.items():
                f.write(f"{cls} {bound}\n")
        for cls, (err, sig) in errors.items():
            if sig > 0:
                db = 10 * math.log10(err / sig)
                assert db <= BANDS[cls][1], (cls, db)
                print(f"gen_resamp: model error class {cls}: {db:.1f} dB")
        return outputs, model


# ============================================================================
# SCENARIOS
# ============================================================================

def words_of_frame(sc, fr, carriers):
    base = fr * FRAME
    slots = sorted(sc.rng.choice(np.arange(0, 40), size=len(carriers), replace=False))
    for c, offset in zip(carriers, slots):
        sc.word(base + int(offset), c)


def scenario_farrow(sc):
    """Bit-exact interpolation, error against ideal interpolation, no drift."""
    sc.config(2, 2, 4, 616)
    for c in range(10):
        sc.band_signal(c, 1)
    for c in range(10, 20):
        sc.band_signal(c, 2)
    frames = 960
    sc.scale_signals(frames + 4)
    index = {c: 8 * int(sc.rng.integers(0, 1 << 22)) for c in range(NUM_CARRIERS)}
    for fr in range(1, frames + 1):
        words_of_frame(sc, fr, list(range(NUM_CARRIERS)))
        for c in range(NUM_CARRIERS):
            if (fr + c) % 13 == 0:
                index[c] += 1
                sc.strobe(fr * FRAME + STROBE_OFFSET + c, c, index[c])
    sc.add((frames + 2) * FRAME, "X")


def loop_run(sc, gain_shift, ramp_max, guard, delays, slot_frames, slots, converge, early=False):
    """Timing loop driven by the residual of a burst-level model of the loop. With
    early set, each burst's estimate arrives before the strobe that ends its own slot,
    as with a short window, so two estimates of a carrier wait at every strobe."""
    sc.config(2, gain_shift, ramp_max, guard)
    carriers = sorted(delays)
    for c in carriers:
        sc.tones[c] = (float(sc.rng.uniform(0, 2 * math.pi)), 0)
    window = max(0, SLOT_QSYM - guard) // 2
    reach = min(ramp_max, RAMP_LIMIT) * window
    applied = {c: [0] for c in carriers}  # correction in force during each slot
    index = {c: 8 * int(sc.rng.integers(0, 1 << 22)) for c in carriers}
    for s in range(slots):
        for k in range(slot_frames):
            fr = 1 + s * slot_frames + k
            words_of_frame(sc, fr, carriers)
        for c in carriers:
            cycle = (1 + (s + 1) * slot_frames) * FRAME - FRAME + STROBE_OFFSET + c
            index[c] += 1
            # The strobe ends slot s and applies the estimate of slot s - 1.
            if s >= 1:
                error = delays[c] - applied[c][s - 1]
                correction = error if gain_shift == 0 else round_shift(error, gain_shift)
                applied[c].append(applied[c][-1] + max(-reach, min(reach, correction)))
                if not early:
                    when = cycle - int(sc.rng.integers(FRAME, slot_frames * FRAME // 2))
                    sc.estimate(when, c, index[c] - 2, error)
            else:
                applied[c].append(applied[c][-1])
            if early and s + 1 < slots:
                when = cycle - int(sc.rng.integers(FRAME, slot_frames * FRAME // 2))
                sc.estimate(when, c, index[c] - 1, delays[c] - applied[c][s])
            sc.strobe(cycle, c, index[c])
            if s >= converge:
                assert abs(delays[c] - applied[c][s]) <= CONVERGED, (c, s, applied[c][s])
                sc.check_timing(cycle - 2, c, delays[c], CONVERGED + TIMING_TOLERANCE)
    sc.add((2 + slots * slot_frames) * FRAME, "X")


def scenario_loop(sc):
    """Register defaults, pull-in from +-0.5 sample."""
    delays = {0: 128, 1: -128, 2: 64, 3: -64, 4: 100, 5: -37, 6: 127, 7: -127}
    loop_run(sc, 2, 4, 616, delays, slot_frames=12, slots=30, converge=13)


def scenario_ramp(sc):
    """Large corrections across input sample boundaries with a wide ramp."""
    delays = {0: 845, 1: -845, 2: -600, 3: 700, 4: 300, 5: -300}
    loop_run(sc, 1, 16, 596, delays, slot_frames=12, slots=34, converge=20)


def scenario_short(sc):
    """Pull-in with every slot captured through a short window."""
    delays = {0: 128, 1: -128, 2: 90, 3: -90, 4: 45, 5: -45, 6: 127, 7: -127}
    loop_run(sc, 2, 4, 616, delays, slot_frames=12, slots=30, converge=13, early=True)


def scenario_late(sc):
    """Directed estimate timing against the strobes of the resampler."""
    sc.config(2, 0, 64, 596)
    slot_frames = 4
    carriers = list(range(17))
    for c in carriers:
        sc.tones[c] = (float(sc.rng.uniform(0, 2 * math.pi)), 0)
    base = {c: 8 * int(sc.rng.integers(1, 1 << 22)) for c in carriers}
    base[7] = 8 * ((1 << 22) - 1) + 5
    slots = 30
    for fr in range(1, slots * slot_frames + 1):
        words_of_frame(sc, fr, carriers)

    def strobe_cycle(c, s):
        return (1 + s * slot_frames) * FRAME + STROBE_OFFSET + c

    for c in carriers:
        for s in range(slots):
            index = base[c] + 1 + s
            if c == 4 and s >= 12:
                index += 16
            if c == 4 and s >= 22:
                index += 16
            sc.strobe(strobe_cycle(c, s), c, index)

    def idx(c, s):
        return base[c] + 1 + s

    sc.estimate(strobe_cycle(0, 3) + 5, 0, idx(0, 2), 40)
    sc.estimate(strobe_cycle(0, 6) - 1, 0, idx(0, 4), -70)
    sc.estimate(strobe_cycle(0, 9), 0, idx(0, 7), 300)
    sc.estimate(strobe_cycle(1, 4) + 1, 1, idx(1, 2), 50)
    sc.estimate(strobe_cycle(1, 12), 1, idx(1, 5), 50)
    sc.estimate(strobe_cycle(2, 10) + 7, 2, idx(2, 3), 70)
    sc.estimate(strobe_cycle(2, 11) + 7, 2, idx(2, 10), -70)
    # two held at once, a second estimate of one burst, a third while two wait
    sc.estimate(strobe_cycle(3, 5) + 9, 3, idx(3, 4), 100)
    sc.estimate(strobe_cycle(3, 5) + 19, 3, idx(3, 5), -200)
    sc.estimate(strobe_cycle(3, 10) + 9, 3, idx(3, 10), 150)
    sc.estimate(strobe_cycle(3, 10) + 19, 3, idx(3, 10), -250)
    sc.estimate(strobe_cycle(3, 20) + 9, 3, idx(3, 20), 330)
    sc.estimate(strobe_cycle(3, 20) + 19, 3, idx(3, 21), -330)
    sc.estimate(strobe_cycle(3, 20) + 29, 3, idx(3, 24), 440)
    # strobes skipped by jumps of the frame model, with one and with two waiting
    sc.estimate(strobe_cycle(4, 11) + 9, 4, idx(4, 11), 30)
    sc.estimate(strobe_cycle(4, 15) + 9, 4, idx(4, 15) + 16, 30)
    sc.estimate(strobe_cycle(4, 20) + 9, 4, idx(4, 20) + 16, -40)
    sc.estimate(strobe_cycle(4, 20) + 19, 4, idx(4, 21) + 16, 60)
    sc.estimate(strobe_cycle(5, 0) - 50, 5, idx(5, -2), 80)
    sc.estimate(strobe_cycle(6, 2) + 9, 6, idx(6, 12), 90)
    for s in range(2, 12):
        sc.estimate(strobe_cycle(7, s + 1) + 30, 7, idx(7, s), int(sc.rng.integers(-300, 300)))
    # carriers 8 to 14: an estimate 2 cycles before to 4 cycles after its carrier's
    # strobe, with the hold empty, with one estimate held and with two held
    for k in range(7):
        c, d = 8 + k, k - 2
        sc.estimate(strobe_cycle(c, 4) + d, c, idx(c, 2), 10 + k)
        sc.estimate(strobe_cycle(c, 9) + 9, c, idx(c, 8), -20 - k)
        sc.estimate(strobe_cycle(c, 10) + d, c, idx(c, 9), 30 + k)
        sc.estimate(strobe_cycle(c, 15) + 9, c, idx(c, 14), 40 + k)
        sc.estimate(strobe_cycle(c, 15) + 19, c, idx(c, 15), -50 - k)
        sc.estimate(strobe_cycle(c, 16) + d, c, idx(c, 16), 60 + k)
    # carrier 15: targets 0 to 4 slots and far ahead of the last strobe
    for j, ahead in enumerate([0, 1, 2, 3, 4, 1 << 20, (1 << 24) - 1]):
        s = 3 + 3 * j
        sc.estimate(strobe_cycle(15, s) + 9, 15, idx(15, s) + ahead - 2, 20 * (j + 1))
    # carrier 16: before its first strobe, one far ahead and one for the second strobe
    sc.estimate(strobe_cycle(16, 0) - 60, 16, idx(16, 0) + 100, 88)
    sc.estimate(strobe_cycle(16, 0) - 40, 16, idx(16, -1), -88)
    for s in range(0, slots, 3):
        sc.check_late(strobe_cycle(7, s) + 30)
    sc.add((slots * slot_frames + 2) * FRAME, "X")


def scenario_reset(sc):
    """Traffic with corrections across clears and resets, words in the first cycle after."""
    sc.config(2, 1, 100, 600)  # a ramp limit above 64 acts as 64
    frames = 480
    index = {c: 8 * int(sc.rng.integers(0, 1 << 22)) for c in range(NUM_CARRIERS)}
    stops = []
    for k in range(6):
        fr = 40 + 70 * k + int(sc.rng.integers(0, 20))
        cycle = fr * FRAME + int(sc.rng.integers(0, 60))
        stops.append((cycle, "R" if k % 2 == 0 else "C", int(sc.rng.integers(1, 6))))
    quiet = [(cyc - 15, cyc + 15) for cyc, _k, _l in stops]

    def is_quiet(cycle):
        return any(lo <= cycle <= hi for lo, hi in quiet)

    for fr in range(1, frames + 1):
        words_of_frame(sc, fr, list(range(NUM_CARRIERS)))
        for c in range(NUM_CARRIERS):
            if (fr + c) % 6 != 0:
                continue
            cycle = fr * FRAME + STROBE_OFFSET + c
            if is_quiet(cycle):
                continue
            index[c] += 1
            sc.strobe(cycle, c, index[c])
            if sc.rng.random() < 0.8:
                when = cycle + int(sc.rng.integers(1, 14 * FRAME))
                if not is_quiet(when) and when < frames * FRAME:
                    sc.estimate(when, c, index[c] - 1, int(sc.rng.integers(-400, 400)))
    for cycle, kind, length in stops:
        if kind == "R":
            sc.add(cycle, "R", length)
            end = cycle + length
        else:
            sc.add(cycle, "C")
            end = cycle + 2
        # The next word moves to the first cycle after the reset or the clear.
        later = [e for e in sc.events if e[1] == "W" and e[0] >= end]
        first = min(later, key=lambda e: e[0])
        sc.used["W"].discard(first[0])
        first[0] = end
        sc.used["W"].add(end)
        sc.check_late(cycle - 16)
    sc.check_late((frames + 1) * FRAME)
    sc.add((frames + 2) * FRAME, "X")


def main():
    """Usage: gen_resamp.py SCENARIO NUM_ANT CASEDIR, writes stim.txt, expect.txt, tones.txt and bounds.txt into CASEDIR."""
    scenario, num_ant, casedir = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    sc = Scenario(num_ant, SEEDS[scenario] + num_ant)
    {"farrow": scenario_farrow, "loop": scenario_loop, "ramp": scenario_ramp,
     "late": scenario_late, "reset": scenario_reset, "short": scenario_short}[scenario](sc)
    outputs, model = sc.run(casedir)
    print(f"gen_resamp: {scenario}, {num_ant} antennas, {len(sc.events)} events, "
          f"{len(outputs)} output words, {model.late} late estimates")


if __name__ == "__main__":
    main()
