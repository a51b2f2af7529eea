#!/usr/bin/env python3

import math
import pathlib
import sys

import numpy as np

from nco_model import (INDEX_MOD, LATENCY, MAX_ANT, NCO_MOD, NUM_CARRIERS, NcoModel,
                       signed32)

SEEDS = {"tone": 101, "loop": 202, "late": 303, "reset": 404, "gear": 505, "short": 606}
FRAME = 96  # cycles between front-end frames in these tests
STROBE_OFFSET = 40  # strobe of carrier c at frame cycle STROBE_OFFSET + c
SETTINGS_OFFSET = 37
CHECK_OFFSET = 90
TONE_AMPLITUDE = 1800
BANK_RATE = 400000.0
PULL_IN_BURSTS = 24
PULL_IN_HZ = 10.0

# Recommended gear: kp 2 with the integrator held for 16 estimates, then kp 6 and ki 13
GEAR = dict(kp=6, ki=13, acq_kp=2, acq_count=16)
GEAR_SETTLED_BURSTS = 24
GEAR_SETTLED_HZ = 10.0
GEAR_NOISE_HZ = 2.0

# Events of one cycle are applied in this order.
ORDER = {"R": 0, "C": 1, "P": 2, "E": 3, "S": 4, "W": 5, "F": 6, "K": 6, "L": 6, "X": 7}


def hz_to_word(hz):
    return int(round(hz / BANK_RATE * 2.0**32)) % NCO_MOD


class Scenario:
    def __init__(self, num_ant, seed):
        self.num_ant = num_ant
        self.rng = np.random.default_rng(seed)
        self.events = []
        self.used = {}
        self.tones = {}  # carrier -> (word, next sample index)
        self.bases = {}  # carrier -> last base word set
        self.tuning = {}  # carrier -> last (bin, enable) set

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

    def settings(self, cycle, carrier, nco_freq, kp, ki, acq_kp=0, acq_count=0, bin_index=0, enable=0):
        self.bases[carrier] = nco_freq % NCO_MOD
        self.tuning[carrier] = (bin_index, enable)
        self.add(cycle, "P", carrier, nco_freq % NCO_MOD, kp, ki, acq_kp, acq_count, bin_index, enable)

    def word(self, cycle, carrier, clipped=None, samples=None):
        if samples is None:
            if carrier in self.tones:
                freq, n = self.tones[carrier]
                angle = 2.0 * math.pi * ((freq * n) % NCO_MOD) / NCO_MOD
                i = int(round(TONE_AMPLITUDE * math.cos(angle)))
                q = int(round(TONE_AMPLITUDE * math.sin(angle)))
                samples = [(i, q)] * MAX_ANT
                self.tones[carrier] = (freq, n + 1)
            else:
                samples = [tuple(int(v) for v in self.rng.integers(-2048, 2048, 2))
                           for _ in range(MAX_ANT)]
        samples = [s if a < self.num_ant else (0, 0) for a, s in enumerate(samples)]
        if clipped is None:
            clipped = int(self.rng.random() < 0.1)
        flat = [v for s in samples for v in s]
        self.add(cycle, "W", carrier, clipped, *flat)

    def strobe(self, cycle, carrier, index, boundary=None):
        frame, slot = divmod(index % INDEX_MOD, 8)
        if boundary is None:
            boundary = int(slot == 0)
        gain = int(self.rng.integers(0, 128))
        self.add(cycle, "S", carrier, frame, slot, gain, boundary)

    def estimate(self, cycle, carrier, index, error):
        frame, slot = divmod(index % INDEX_MOD, 8)
        cycle = self.free_cycle(cycle, "E")
        self.add(cycle, "E", carrier, frame, slot, signed32(error))
        return cycle

    def check_word(self, cycle, carrier):
        self.add(cycle, "F", carrier, 0)

    def check_pull_in(self, cycle, carrier, tone, limit):
        self.add(cycle, "K", carrier, tone, limit, 0)

    def check_late(self, cycle):
        self.add(cycle, "L", 0)

    # MODEL RUN
    def run(self, casedir):
        model = NcoModel(self.num_ant)
        # A late pulse can follow its estimate or strobe by a few cycles, so the
        # count is checked only where none came in the cycles before.
        busy = {e[0] + d for e in self.events if e[1] in "ESRC" for d in range(12)}
        for ev in self.events:
            if ev[1] == "L":
                while ev[0] in busy:
                    ev[0] += 1
        # The word in force follows its strobe by seven cycles.
        updating = {(e[2][0], e[0] + d) for e in self.events if e[1] == "S" for d in range(8)}
        for ev in self.events:
            if ev[1] == "F":
                while (ev[2][0], ev[0]) in updating:
                    ev[0] += 1
        self.events.sort(key=lambda e: (e[0], ORDER[e[1]]))
        outputs = []
        drops = []
        # Words offered while the reset or the clear is asserted are never taken.
        ignored = []
        for cycle, kind, args in self.events:
            if kind == "R":
                ignored.append((cycle, cycle + args[0] - 1))
            elif kind == "C":
                ignored.append((cycle, cycle + 1))
        for ev in self.events:
            cycle, kind, args = ev
            if kind == "R":
                model.hard_reset()
                drops.append((cycle - (LATENCY - 1), cycle + args[0] - 1))
            elif kind == "C":
                model.clear()
                drops.append((cycle - (LATENCY - 1), cycle + 1))
            elif kind == "P":
                model.set_settings(*args)
            elif kind == "E":
                model.estimate(*args)
            elif kind == "S":
                carrier, frame, slot, _gain, boundary = args
                model.strobe(carrier, frame, slot, boundary)
            elif kind == "W":
                if any(lo <= cycle <= hi for lo, hi in ignored):
                    continue
                carrier, clipped = args[0], args[1]
                samples = [(args[2 + 2 * a], args[3 + 2 * a]) for a in range(MAX_ANT)]
                out, used = model.word(carrier, samples)
                outputs.append((cycle, carrier, clipped, out, used))
            elif kind == "F":
                args[1] = model.carriers[args[0]].word
            elif kind == "K":
                carrier, tone, limit, _ = args
                residual = signed32(tone - model.carriers[carrier].word)
                args[3] = residual
                assert abs(residual) <= limit, (carrier, cycle, residual)
            elif kind == "L":
                args[0] = model.late

        casedir = pathlib.Path(casedir)
        with open(casedir / "stim.txt", "w") as f:
            for cycle, kind, args in self.events:
                f.write(f"{cycle} {kind} {' '.join(str(a) for a in args)}\n")
        kept = 0
        with open(casedir / "expect.txt", "w") as f:
            for cycle, carrier, clipped, out, _used in outputs:
                if any(lo <= cycle <= hi for lo, hi in drops):
                    continue
                flat = " ".join(f"{i} {q}" for i, q in out)
                f.write(f"{cycle + LATENCY} {carrier} {clipped} {flat}\n")
                kept += 1
        with open(casedir / "tones.txt", "w") as f:
            for carrier, (freq, _n) in sorted(self.tones.items()):
                f.write(f"{carrier} {freq}\n")
        return kept, model


# ============================================================================
# SCENARIOS
# ============================================================================

def random_error(rng):
    kind = rng.integers(0, 4)
    if kind == 0:
        return int(rng.integers(-(1 << 31), 1 << 31))
    if kind == 1:
        return int(rng.integers(-2000, 2001))
    return int(rng.integers(-(1 << 24), 1 << 24))


def traffic(sc, frames, first_frame=1, slot_frames=12, estimate_rate=0.8, quiet=()):
    """Every carrier gets a word per frame, a strobe per slot and estimates.

    quiet lists (lo, hi) cycle ranges where no strobe, estimate or settings change
    may fall, around resets and clears.
    """
    rng = sc.rng

    def is_quiet(cycle):
        return any(lo <= cycle <= hi for lo, hi in quiet)

    slot_of = {c: int(rng.integers(0, 1 << 22)) * 8 + int(rng.integers(0, 8))
               for c in range(NUM_CARRIERS)}
    phase_of = {c: int(rng.integers(0, slot_frames)) for c in range(NUM_CARRIERS)}
    planned = []  # (cycle, carrier, index, error)
    for fr in range(first_frame, first_frame + frames):
        base = fr * FRAME
        # words, carrier order, a few gaps
        gaps = sorted(rng.choice(np.arange(0, 38), size=NUM_CARRIERS, replace=False))
        for c in range(NUM_CARRIERS):
            sc.word(base + int(gaps[c]), c)
        # now and then two more words of one carrier in consecutive cycles
        if fr % 10 == 0:
            c = int(rng.integers(0, NUM_CARRIERS))
            sc.word(base + 38, c)
            sc.word(base + 39, c)
        # settings changes
        # A third of them keep the base word, and half of them the bin and enable.
        if rng.random() < 0.05 and not is_quiet(base + SETTINGS_OFFSET):
            c = int(rng.integers(0, NUM_CARRIERS))
            word = sc.bases.get(c, 0) if rng.random() < 0.3 else int(rng.integers(0, NCO_MOD))
            tuning = sc.tuning.get(c, (0, 0)) if rng.random() < 0.5 else (int(rng.integers(0, 64)), int(rng.integers(0, 2)))
            sc.settings(base + SETTINGS_OFFSET, c, word, int(rng.integers(0, 16)), int(rng.integers(0, 16)),
                        int(rng.integers(0, 16)), int(rng.integers(0, 128)), *tuning)
        # strobes
        for c in range(NUM_CARRIERS):
            if (fr + phase_of[c]) % slot_frames != 0:
                continue
            cycle = base + STROBE_OFFSET + c
            if is_quiet(cycle):
                continue
            slot_of[c] += 1
            sc.strobe(cycle, c, slot_of[c])
            # estimate of the slot that just ended, due at the strobe after next
            burst = slot_of[c] - 1
            roll = rng.random()
            if roll < estimate_rate:
                offset = int(rng.integers(1, slot_frames * FRAME - 2))
                when = cycle + offset
            elif roll < estimate_rate + 0.05:
                when = cycle + slot_frames * FRAME  # same cycle as its strobe
            elif roll < estimate_rate + 0.12:
                when = cycle + slot_frames * FRAME + int(rng.integers(1, 200))  # late
            else:
                continue
            planned.append((when, c, burst, random_error(rng)))
    last = (first_frame + frames) * FRAME
    for when, c, burst, err in planned:
        if when < last - FRAME and not is_quiet(when):
            sc.estimate(when, c, burst, err)
    return last


def scenario_tone(sc):
    rng = sc.rng
    special = [0, 1, NCO_MOD - 1, 1 << 31, 1 << 30, hz_to_word(1000), hz_to_word(-1000),
               hz_to_word(100000), hz_to_word(-199999)]
    for c in range(NUM_CARRIERS):
        freq = special[c] if c < len(special) else int(rng.integers(0, NCO_MOD))
        sc.settings(2, c, freq, int(rng.integers(0, 16)), int(rng.integers(0, 16)), int(rng.integers(0, 16)),
                    int(rng.integers(0, 128)))
    sc.add(5, "C")  # take the settings as after a soft reset
    for c in range(5):
        sc.tones[c] = (int(rng.integers(0, NCO_MOD)), 0)
    frames = 1500
    last = traffic(sc, frames)
    for fr in range(1, frames + 1, 7):
        for c in range(NUM_CARRIERS):
            sc.check_word(fr * FRAME + CHECK_OFFSET, c)
    for fr in range(50, frames, 50):
        sc.check_late(fr * FRAME + CHECK_OFFSET)
    sc.check_late(last + 10)
    sc.add(last + 20, "X")


def scenario_loop(sc):
    """Frequency loop pull-in from +-1 kHz with the default gains."""
    rng = sc.rng
    kp, ki = 2, 5
    slot_frames = 16
    slots = 40
    limit = hz_to_word(PULL_IN_HZ)
    carriers = list(range(12))
    offsets = [1000.0, -1000.0]
    bases = {}
    for c in carriers:
        bases[c] = hz_to_word(float(rng.uniform(-90000, 90000)))
        offset = offsets[c % 2] * (1.0 if c < 8 else 0.999)
        sc.settings(2, c, bases[c], kp, ki)
        sc.tones[c] = ((bases[c] + hz_to_word(offset)) % NCO_MOD, 0)
    sc.add(5, "C")
    model_words = {c: [] for c in carriers}
    # Estimates follow an ideal estimator of the residual in the slot, which needs
    # the word in force of that slot, which a first pass of the model provides.
    events = []
    slot_index = {c: 8 * int(rng.integers(0, 1 << 22)) + 7 for c in carriers}
    for s in range(slots + 2):
        for c in carriers:
            cycle = (1 + s * slot_frames) * FRAME + STROBE_OFFSET + c
            events.append((cycle, c, slot_index[c] + 1 + s))
    for fr in range(1, (slots + 2) * slot_frames + 1):
        for c in carriers:
            sc.word(fr * FRAME + c, c, clipped=0)

    # Run the loop with the model as the slots go, then place the estimates.
    probe = NcoModel(sc.num_ant)
    for c in carriers:
        probe.set_settings(c, bases[c], kp, ki)
    probe.clear()
    for cycle, c, index in events:
        frame, slot = divmod(index, 8)
        s = index - slot_index[c] - 1
        if s >= 2:
            # estimate of burst s - 2, measured in that slot
            prev_word = model_words[c][s - 2]
            tone = sc.tones[c][0]
            err = signed32(tone - prev_word)
            when = cycle - int(rng.integers(FRAME, slot_frames * FRAME // 2))
            probe.estimate(c, *divmod(index - 2, 8), err)
            sc.estimate(when, c, index - 2, err)
        probe.strobe(c, frame, slot, int(slot == 0))
        sc.strobe(cycle, c, index, int(slot == 0))
        model_words[c].append(probe.carriers[c].word)
        sc.check_word(cycle + FRAME // 4, c)
        if s >= PULL_IN_BURSTS:
            sc.check_pull_in(cycle + FRAME // 4, c, sc.tones[c][0], limit)
    end = (slots + 3) * slot_frames * FRAME
    sc.check_late(end - 10)
    sc.add(end, "X")


def scenario_short(sc):
    """Pull-in with every slot captured through a short window: the estimate of a
    burst arrives before the strobe that ends its own slot, so two estimates of a
    carrier wait at every strobe and each must be applied at its own."""
    rng = sc.rng
    slot_frames = 8
    slots = 48
    limit = hz_to_word(PULL_IN_HZ)
    carriers = list(range(16))
    bases = {}
    for c in carriers:
        bases[c] = hz_to_word(float(rng.uniform(-90000, 90000)))
        offset = (900.0 if c % 2 == 0 else -800.0) * (1.0 if c < 8 else 0.5)
        if c < 8:
            sc.settings(2, c, bases[c], **GEAR, bin_index=c, enable=1)
        else:
            sc.settings(2, c, bases[c], 2, 5, bin_index=c, enable=1)
        sc.tones[c] = ((bases[c] + hz_to_word(offset)) % NCO_MOD, 0)
    sc.add(5, "C")
    slot_index = {c: 8 * int(rng.integers(0, 1 << 22)) + 7 for c in carriers}
    for fr in range(1, (slots + 2) * slot_frames + 1):
        for c in carriers:
            sc.word(fr * FRAME + c, c, clipped=0)

    probe = NcoModel(sc.num_ant)
    for c in carriers:
        if c < 8:
            probe.set_settings(c, bases[c], GEAR["kp"], GEAR["ki"], GEAR["acq_kp"], GEAR["acq_count"], c, 1)
        else:
            probe.set_settings(c, bases[c], 2, 5, 0, 0, c, 1)
    probe.clear()
    words = {c: [] for c in carriers}
    for s in range(slots + 2):
        for c in carriers:
            cycle = (1 + s * slot_frames) * FRAME + STROBE_OFFSET + c
            index = slot_index[c] + 1 + s
            frame, slot = divmod(index, 8)
            if s >= 1:
                # burst of the slot that this strobe ends, measured with its own word
                err = signed32(sc.tones[c][0] - words[c][s - 1])
                when = cycle - int(rng.integers(FRAME, slot_frames * FRAME // 2))
                probe.estimate(c, *divmod(index - 1, 8), err)
                sc.estimate(when, c, index - 1, err)
            probe.strobe(c, frame, slot, int(slot == 0))
            sc.strobe(cycle, c, index, int(slot == 0))
            words[c].append(probe.carriers[c].word)
            sc.check_word(cycle + FRAME // 4, c)
            if s >= PULL_IN_BURSTS:
                sc.check_pull_in(cycle + FRAME // 4, c, sc.tones[c][0], limit)
    end = (slots + 3) * slot_frames * FRAME
    for s in range(4, slots, 8):
        sc.check_late((1 + s * slot_frames) * FRAME + CHECK_OFFSET)
    sc.check_late(end - 10)
    sc.add(end, "X")
    assert probe.late == 0 and len(probe.applied) == len(carriers) * slots, (probe.late, len(probe.applied))


def scenario_gear(sc):
    """Pull-in from +-1 kHz with the recommended gear and slightly noisy estimates, then a
    commit that moves the base word by 500 Hz (a third of the carriers), changes the bin
    (a third) or changes nothing (a third)."""
    rng = sc.rng
    slot_frames = 8
    slots = 120
    moved_at = 60
    limit = hz_to_word(GEAR_SETTLED_HZ)
    carriers = list(range(12))
    bases = {}
    for c in carriers:
        bases[c] = hz_to_word(float(rng.uniform(-90000, 90000)))
        offset = (1000.0 if c % 2 == 0 else -1000.0) * (1.0 if c < 8 else 0.999)
        sc.settings(2, c, bases[c], **GEAR, bin_index=c, enable=1)
        sc.tones[c] = ((bases[c] + hz_to_word(offset)) % NCO_MOD, 0)
    sc.add(5, "C")
    slot_index = {c: 8 * int(rng.integers(0, 1 << 22)) + 7 for c in carriers}
    for fr in range(1, (slots + 2) * slot_frames + 1):
        for c in carriers:
            sc.word(fr * FRAME + c, c, clipped=0)

    probe = NcoModel(sc.num_ant)
    for c in carriers:
        probe.set_settings(c, bases[c], GEAR["kp"], GEAR["ki"], GEAR["acq_kp"], GEAR["acq_count"], c, 1)
    probe.clear()
    words = {c: [] for c in carriers}
    moved = set()
    noise = hz_to_word(GEAR_NOISE_HZ)
    for s in range(slots + 2):
        for c in carriers:
            cycle = (1 + s * slot_frames) * FRAME + STROBE_OFFSET + c
            index = slot_index[c] + 1 + s
            frame, slot = divmod(index, 8)
            if s >= 2:
                err = signed32(sc.tones[c][0] - words[c][s - 2] + int(round(noise * rng.standard_normal())))
                when = cycle - int(rng.integers(FRAME, slot_frames * FRAME // 2))
                probe.estimate(c, *divmod(index - 2, 8), err)
                sc.estimate(when, c, index - 2, err)
            probe.strobe(c, frame, slot, int(slot == 0))
            sc.strobe(cycle, c, index, int(slot == 0))
            words[c].append(probe.carriers[c].word)
            sc.check_word(cycle + FRAME // 4, c)
            settled = GEAR_SETTLED_BURSTS <= s < moved_at or s >= moved_at + 8 + GEAR_SETTLED_BURSTS
            if settled:
                sc.check_pull_in(cycle + FRAME // 4, c, sc.tones[c][0], limit)
            # The commit is taken at the first boundary at or after slot moved_at.
            if moved_at - 1 <= s and slot == 7 and c not in moved:
                moved.add(c)
                base = (bases[c] + hz_to_word(500.0)) % NCO_MOD if c % 3 == 0 else bases[c]
                bin_index = c + 20 if c % 3 == 1 else c
                sc.settings(cycle + FRAME, c, base, **GEAR, bin_index=bin_index, enable=1)
                probe.set_settings(c, base, GEAR["kp"], GEAR["ki"], GEAR["acq_kp"], GEAR["acq_count"], bin_index, 1)
    end = (slots + 3) * slot_frames * FRAME
    sc.check_late(end - 10)
    sc.add(end, "X")


def scenario_late(sc):
    """Directed timing of estimates against their strobes."""
    rng = sc.rng
    slot_frames = 4
    for c in range(NUM_CARRIERS):
        sc.settings(2, c, int(rng.integers(0, NCO_MOD)), 1, 0)
    sc.add(5, "C")
    frames = 40 * slot_frames
    carriers = range(19)
    for fr in range(1, frames + 1):
        for c in carriers:
            sc.word(fr * FRAME + c, c)

    def strobe_cycle(c, s):
        return (1 + s * slot_frames) * FRAME + STROBE_OFFSET + c

    base = {c: 8 * int(rng.integers(1, 1 << 22)) for c in carriers}
    base[7] = 8 * ((1 << 22) - 1) + 3  # frame number wraps
    for c in carriers:
        for s in range(38):
            index = base[c] + 1 + s
            if c == 4 and s >= 20:
                index += 16  # the frame model jumps ahead
            if c == 4 and s >= 32:
                index += 16
            sc.strobe(strobe_cycle(c, s), c, index)
            sc.check_word(strobe_cycle(c, s) - 3, c)
            sc.check_word(strobe_cycle(c, s) + 10, c)
        sc.check_word(strobe_cycle(c, 0) - 30, c)

    def idx(c, s):
        return base[c] + 1 + s

    # carrier 0: on time early, late in the slot, and in the strobe's own cycle
    sc.estimate(strobe_cycle(0, 3) + 5, 0, idx(0, 2), 4000000)
    sc.estimate(strobe_cycle(0, 6) - 1, 0, idx(0, 4), -6000000)
    sc.estimate(strobe_cycle(0, 9), 0, idx(0, 7), 123456789)
    # carrier 1: one cycle after its strobe, and long after
    sc.estimate(strobe_cycle(1, 4) + 1, 1, idx(1, 2), 5000000)
    sc.estimate(strobe_cycle(1, 12), 1, idx(1, 5), 5000000)
    # carrier 2: an old burst, then a good one
    sc.estimate(strobe_cycle(2, 10) + 7, 2, idx(2, 3), 7000000)
    sc.estimate(strobe_cycle(2, 11) + 7, 2, idx(2, 10), -7000000)
    # carrier 3: two estimates held at once, each applied at its own strobe, then
    # one replaced by a second estimate of the same burst, then a third while two wait
    sc.estimate(strobe_cycle(3, 5) + 9, 3, idx(3, 4), 1000000)
    sc.estimate(strobe_cycle(3, 5) + 19, 3, idx(3, 5), 2000000)
    sc.estimate(strobe_cycle(3, 10) + 9, 3, idx(3, 10), 1500000)
    sc.estimate(strobe_cycle(3, 10) + 19, 3, idx(3, 10), -2500000)
    sc.estimate(strobe_cycle(3, 20) + 9, 3, idx(3, 20), 3300000)
    sc.estimate(strobe_cycle(3, 20) + 19, 3, idx(3, 21), -3300000)
    sc.estimate(strobe_cycle(3, 20) + 29, 3, idx(3, 24), 4400000)
    # carrier 4: its strobe is skipped by a jump of the frame model, with one and
    # then with two estimates waiting
    sc.estimate(strobe_cycle(4, 19) + 9, 4, idx(4, 19), 3000000)
    sc.estimate(strobe_cycle(4, 25) + 9, 4, idx(4, 25) + 16, 3000000)
    sc.estimate(strobe_cycle(4, 30) + 9, 4, idx(4, 30) + 16, -3000000)
    sc.estimate(strobe_cycle(4, 30) + 19, 4, idx(4, 31) + 16, 2000000)
    # carrier 5: before its first strobe
    sc.estimate(strobe_cycle(5, 0) - 50, 5, idx(5, -2), 8000000)
    # carrier 6: too far ahead, dropped
    sc.estimate(strobe_cycle(6, 2) + 9, 6, idx(6, 12), 9000000)
    # carrier 7: across the frame number wrap
    for s in range(2, 12):
        sc.estimate(strobe_cycle(7, s + 1) + 30, 7, idx(7, s), int(rng.integers(-1 << 26, 1 << 26)))
    # carrier 8: estimate and strobe of another carrier in the same cycle
    sc.estimate(strobe_cycle(9, 6), 8, idx(8, 5), 11111111)
    # carriers 10 to 16: an estimate 2 cycles before to 4 cycles after its carrier's
    # strobe, with the hold empty, with one estimate held and with two held
    for k in range(7):
        c, d = 10 + k, k - 2
        sc.estimate(strobe_cycle(c, 4) + d, c, idx(c, 2), 100000 * (k + 1))
        sc.estimate(strobe_cycle(c, 11) + 9, c, idx(c, 10), -200000 * (k + 1))
        sc.estimate(strobe_cycle(c, 12) + d, c, idx(c, 11), 300000 * (k + 1))
        sc.estimate(strobe_cycle(c, 19) + 9, c, idx(c, 18), 400000 * (k + 1))
        sc.estimate(strobe_cycle(c, 19) + 19, c, idx(c, 19), -500000 * (k + 1))
        sc.estimate(strobe_cycle(c, 20) + d, c, idx(c, 20), 600000 * (k + 1))
    # carrier 17: targets 0 to 4 slots and far ahead of the last strobe
    for j, ahead in enumerate([0, 1, 2, 3, 4, 1 << 20, (1 << 24) - 1, 1 << 24]):
        s = 4 + 4 * j
        sc.estimate(strobe_cycle(17, s) + 9, 17, idx(17, s) + ahead - 2, 700000 * (j + 1))
    # carrier 18: before its first strobe, one far ahead and one for the second strobe
    sc.estimate(strobe_cycle(18, 0) - 60, 18, idx(18, 0) + 100, 8800000)
    sc.estimate(strobe_cycle(18, 0) - 40, 18, idx(18, -1), -8800000)
    for s in range(0, 38, 4):
        sc.check_late(strobe_cycle(9, s) + 20)
    sc.check_late(strobe_cycle(9, 37) + 30)
    sc.add((frames + 1) * FRAME + 20, "X")


def scenario_reset(sc):
    """Traffic across clears and hardware resets, with words in their first cycle."""
    rng = sc.rng
    for c in range(NUM_CARRIERS):
        sc.settings(2, c, int(rng.integers(0, NCO_MOD)), int(rng.integers(1, 6)),
                    int(rng.integers(0, 8)))
    sc.add(5, "C")
    for c in range(4):
        sc.tones[c] = (int(rng.integers(0, NCO_MOD)), 0)
    frames = 400
    events = []
    for k in range(6):
        fr = 40 + 60 * k + int(rng.integers(0, 20))
        cycle = fr * FRAME + int(rng.integers(0, 36))
        if k % 2 == 0:
            length = int(rng.integers(1, 6))
            events.append((cycle, "R", length))
        else:
            events.append((cycle, "C", 0))
    quiet = [(cyc - 15, cyc + 15) for cyc, _k, _l in events]
    last = traffic(sc, frames, slot_frames=6, quiet=quiet)
    for cyc, kind, length in events:
        if kind == "R":
            sc.add(cyc, "R", length)
            end = cyc + length
        else:
            sc.add(cyc, "C")
            end = cyc + 2
        # a word on the first cycle after the reset or clear, carrier 34
        if not any(e[0] == end and e[1] == "W" for e in sc.events):
            sc.word(end, 34)
        for c in range(NUM_CARRIERS):
            sc.check_word(end + 30, c)
        sc.check_late(cyc - 16)
    for fr in range(1, frames + 1, 5):
        for c in range(NUM_CARRIERS):
            sc.check_word(fr * FRAME + CHECK_OFFSET, c)
    sc.add(last + 20, "X")


def main():
    """Usage: gen_nco.py SCENARIO NUM_ANT CASEDIR, writes stim.txt, expect.txt and tones.txt into CASEDIR."""
    scenario, num_ant, casedir = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    sc = Scenario(num_ant, SEEDS[scenario] + num_ant)
    {"tone": scenario_tone, "loop": scenario_loop, "late": scenario_late,
     "reset": scenario_reset, "gear": scenario_gear, "short": scenario_short}[scenario](sc)
    kept, model = sc.run(casedir)
    print(f"gen_nco: {scenario}, {num_ant} antennas, {len(sc.events)} events, "
          f"{kept} output words, {model.late} late estimates, {len(model.applied)} applied")


if __name__ == "__main__":
    main()
