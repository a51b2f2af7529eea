#!/usr/bin/env python3

import copy
import os
import sys

import numpy as np

import sched_model as M

FRAME_BASE = 0x0009_1A2B_3800_0000  # bank frames scanned at cycle 0


def frame_of_word(entry, cycle):
    """Bank frame of a word. The testbench steps the count of scanned frames every 32
    cycles and tags every second word with the frame before the count."""
    return FRAME_BASE + (cycle >> 5) - entry % 2
RELEASE_CYCLE = 4  # first cycle with rst_n high in the testbench
START_CYCLE = 40  # first cycle with words
PAD = 10  # idle cycles on each side of a register event

# WORD ENTRY (256 bits)
# [255:224] cycle, [223:218] carrier, [217] clipped, [216] take,
# [215:190] channelizer strobe, [189:183] strobe gain, [180] drop, [179] acquire,
# [178] acquire bank, [177:153] frame_now, [152:127] NCO strobe, [126:101] resampler strobe,
# [95:0] samples. A strobe is {valid, slot[2:0], frame[21:0]}.
STROBE_LSB = (190, 127, 101)


def pack_word(cycle, c, clipped, data, ev):
    v = cycle << 224 | c << 218 | clipped << 217 | int(ev["take"]) << 216
    for kind, strobe in enumerate(ev["strobes"]):
        if strobe is not None:
            slot, frame = strobe
            v |= (1 << 25 | slot << 22 | frame) << STROBE_LSB[kind]
    if ev["strobe_gain"] is not None:
        v |= ev["strobe_gain"] << 183
    v |= int(ev["drop"]) << 180
    if ev["acquire"] is not None:
        v |= 1 << 179 | ev["acquire"] << 178
    frame_now, slot_now = ev["frame_now"]
    v |= (frame_now << 3 | slot_now) << 153
    for a, (i, q) in enumerate(data):
        v |= ((q & 0xFFF) << 12 | (i & 0xFFF)) << (24 * a)
    return v


class Case:
    def __init__(self, name, seed, num_ant=4, quiet=30000):
        self.name = name
        self.quiet = quiet  # cycles from the last window close to a hold, reset or clear
        self.rng = np.random.default_rng(seed)
        self.num_ant = num_ant
        self.model = M.SchedulerModel(num_ant, RELEASE_CYCLE)
        self.cycle = START_CYCLE
        self.words = []
        self.events = []
        self.hold = False
        self.held = []
        self.last_close = -10 * quiet
        self.level = lambda c, frame, slot: None  # None: full-scale uniform samples
        self.clip_rate = lambda c, frame, slot: 0.0
        self.noburst = lambda w: (w["carrier"] * 7 + w["frame"] * 3 + w["slot"]) % 3 == 0
        self.fault_jobs = {}
        self.follow_takes = False
        self.strobe_order = False  # check that strobes of a kind never repeat or go back
        self.last_strobe = {}

    # REGISTER AND CONTROL EVENTS
    def _event(self, text):
        self.cycle += PAD
        self.events.append((self.cycle, text))
        self.cycle += PAD

    def set_global(self, **fields):
        for k, v in fields.items():
            setattr(self.model.g, k, v)
        g = self.model.g
        self._event(f"GLOBAL {g.enable} {g.table_bank} {g.taps0} {g.taps1} {g.agc_enable} "
                    f"{g.agc_step} {g.agc_target} {g.agc_fixed_gain} {g.win_pre} {g.win_len} "
                    f"{g.guard}")

    def set_shadow(self, c, **fields):
        s = self.model.shadow[c]
        for k, v in fields.items():
            setattr(s, k, v)
        self._event(f"SHADOW {c} {s.enable} {s.bin} {s.ring} {s.kp} {s.ki} {s.nco} {s.offset} "
                    f"{s.mask} {s.fn} {s.fload}")

    def commit(self, c, **fields):
        if fields:
            self.set_shadow(c, **fields)
        self.cycle += PAD
        self.events.append((self.cycle, f"COMMIT {c}"))
        if self.model.commit(c, self.cycle):
            self.events.append((self.cycle, f"ITAKE {c}"))
        self.cycle += PAD

    def set_hold(self, on):
        if on:
            assert self.cycle - self.last_close > self.quiet, "hold too close to a window close"
        self.hold = on
        self._event(f"HOLD {int(on)}")
        if not on:
            for b, c in self.held:
                self.model.release(b, c)
            self.held = []

    def set_drain(self, on):
        self.cycle += PAD
        self.model.set_drain(on, self.cycle)
        self.events.append((self.cycle, f"DRAIN {int(on)}"))
        self.cycle += PAD

    def pause(self, distance, c=None):
        """No word for a while. With a carrier given, its word comes exactly this many cycles
        after the last word, and otherwise the next word comes at least that late."""
        self.cycle += distance - 2
        if c is not None:
            self.word(c, 1)

    def clear(self):
        assert self.cycle - self.last_close > self.quiet, "clear too close to a window close"
        self.cycle += PAD
        self.model.finish(self.cycle - 1)
        self.events.append((self.cycle, "CLEARHI"))
        self.events.append((self.cycle + 2, "CLEARLO"))
        self.cycle += 2
        self.model.clear(self.cycle)
        self.held = []

    def reset(self, length=5):
        assert self.cycle - self.last_close > self.quiet, "reset too close to a window close"
        self.cycle += PAD
        self.model.finish(self.cycle - 1)
        self.events.append((self.cycle, "RSTLO"))
        self.events.append((self.cycle + length, "RSTHI"))
        self.cycle += length
        self.model.hw_reset(self.cycle)
        self.held = []

    # WORDS
    def _samples(self, c):
        st = self.model.carriers[c]
        frame, slot = st.frame_now
        level = self.level(c, frame, slot)
        data = []
        for _ in range(self.num_ant):
            if level is None:
                i, q = self.rng.integers(-2048, 2048, size=2)
            else:
                i, q = np.clip(np.round(self.rng.normal(size=2) * level), -2048, 2047)
            data.append((int(i), int(q)))
        clipped = int(self.rng.random() < self.clip_rate(c, frame, slot))
        return data, clipped

    def word(self, c, gap=0):
        self.cycle += gap
        cycle = self.cycle
        self.cycle += 1
        data, clipped = self._samples(c)
        entry = len(self.words)
        ev = self.model.word(entry, cycle, c, data, clipped, M.timestamp(frame_of_word(entry, cycle)))
        for b in ev["closes"]:
            self.last_close = cycle
            if self.hold:
                self.held.append((b, c))
            else:
                self.model.release(b, c)
        self.words.append(pack_word(cycle, c, clipped, data, ev))
        if self.strobe_order:
            for kind, strobe in enumerate(ev["strobes"]):
                if strobe is not None:
                    last = self.last_strobe.get((c, kind))
                    self.last_strobe[(c, kind)] = strobe
                    if last is not None:
                        step = (((strobe[1] - last[1]) % M.FRAME_MOD) * M.SLOTS + strobe[0]
                                - last[0]) % (M.FRAME_MOD * M.SLOTS)
                        assert 0 < step < 4 * M.SLOTS, \
                            f"carrier {c} strobe kind {kind}: {last} followed by {strobe}"
        # Words that follow a take closely were placed with the old offset in the pipeline.
        if ev["take"] and self.follow_takes:
            self.word(c, int(self.rng.integers(0, 5)))

    def rounds(self, carriers, count, gap=(1, 5), double=0.05):
        """count rounds of one word per carrier, in carrier order with random gaps. A carrier
        sometimes sends its next word in the following cycle."""
        for _ in range(count):
            for c in carriers:
                self.word(c, int(self.rng.integers(gap[0], gap[1] + 1)))
                if self.rng.random() < double:
                    self.word(c, 0)

    def position(self, c):
        """Frame position of carrier c's next word under its active offset."""
        st = self.model.carriers[c]
        off = self.model.active[c].offset % M.FRAME
        return (st.phase - off) % M.FRAME

    def run_to(self, carriers, c, target, gap=(1, 5), double=0.05):
        """Run rounds until carrier c's next word lies at frame position target (to 2 qsym)."""
        for _ in range(3000):
            if (target - self.position(c)) % M.FRAME < 6:
                return
            self.rounds(carriers, 1, gap, double)
        raise RuntimeError("position not reached")

    # OUTPUT
    def write(self, outdir):
        self.model.finish(self.cycle + 1)
        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "stim.hex"), "w") as f:
            for v in self.words:
                f.write(f"{v:064x}\n")
        with open(os.path.join(outdir, "events.txt"), "w") as f:
            for cycle, text in sorted(self.events, key=lambda e: e[0]):
                f.write(f"{cycle} {text}\n")
            f.write(f"{self.cycle + 2} END\n")
        with open(os.path.join(outdir, "jobs.txt"), "w") as f:
            for n, w in enumerate(self.model.jobs):
                mode = self.fault_jobs.get(n, 0)
                f.write(" ".join(str(x) for x in (
                    w["carrier"], w["buffer"], w["frame"], w["slot"], w["length"], w["nominal"],
                    w["half"], w["guard_open"], w["guard_close"], w["timestamp"], w["gain"],
                    w["clip_count"], w["power"], w["nco"], w["bank"], w["taps"], w["ring"],
                    w["changed"], w["first"], int(self.noburst(w)), mode, w["stall"])) + "\n")
        counts = self.model.counts
        with open(os.path.join(outdir, "counts.txt"), "w") as f:
            f.write(f"{len(self.words)} {len(self.events)} {len(self.model.jobs)} {counts['drop']} "
                    f"{counts['suppress']} {counts['clip']} {counts['acquire']} {counts['take']} "
                    f"{counts['stall']} {len(self.model.stalled_spans)}\n")
        with open(os.path.join(outdir, "stalls.txt"), "w") as f:
            for pulse, (first, last) in zip(self.model.stall_pulses, self.model.stalled_spans):
                f.write(f"{pulse} {first} {last}\n")
        print(f"{self.name}: {len(self.words)} words, {len(self.events)} events, "
              f"{len(self.model.jobs)} jobs, counts {counts}")


def start(case, carriers, offsets, fn_base=100, mask=0xFF):
    case.set_global(enable=1)
    rng = case.rng
    for c, off in zip(carriers, offsets):
        case.commit(c, enable=1, bin=c, ring=c % 4, nco=int(rng.integers(0, 1 << 32)),
                    offset=off, mask=mask, fn=fn_base * c + 7, fload=1)


WORDS_PER_FRAME = M.FRAME // 2


# CASES
def case_frame(outdir):
    case = Case("frame", 11)
    case.follow_takes = True
    carriers = [0, 5, 11, 17, 23, 34]
    start(case, carriers, [0, 1, 313, 2499, 4999, 1234])
    case.rounds(carriers, int(3.3 * WORDS_PER_FRAME))
    # New geometry and leads, a short pre-window and the other table bank
    case.set_global(enable=0)
    case.set_global(win_pre=7, win_len=150, guard=600, table_bank=1, taps1=4)
    case.set_global(enable=1)
    case.rounds(carriers, int(1.5 * WORDS_PER_FRAME))
    case.set_global(enable=0)
    case.set_global(win_pre=31, win_len=200, guard=624, table_bank=0, taps0=3)
    case.set_global(enable=1)
    case.rounds(carriers, int(1.2 * WORDS_PER_FRAME))
    case.write(outdir)


def every_slot(case, carriers):
    """Every carrier has one job for each slot from its first to its last, in order."""
    for c in carriers:
        seq = [(w["frame"], w["slot"]) for w in case.model.jobs if w["carrier"] == c]
        assert len(seq) > 2 * M.SLOTS, f"carrier {c}: only {len(seq)} jobs"
        for (f0, s0), (f1, s1) in zip(seq, seq[1:]):
            assert (f1, s1) == ((f0 + (s0 == 7)) % M.FRAME_MOD, (s0 + 1) % 8), \
                f"carrier {c}: ({f0}, {s0}) followed by ({f1}, {s1})"


def case_aligned(outdir):
    case = Case("aligned", 21)
    carriers = list(range(M.NUM_CARRIERS))
    start(case, carriers, [0] * M.NUM_CARRIERS, fn_base=0)
    case.rounds(carriers, int(3.1 * WORDS_PER_FRAME), gap=(1, 5), double=0.02)
    every_slot(case, carriers)
    assert case.model.counts["drop"] == 0
    case.write(outdir)


def case_backlog(outdir):
    case = Case("backlog", 31)
    carriers = list(range(M.NUM_CARRIERS))
    start(case, carriers, [0] * M.NUM_CARRIERS, fn_base=0)
    case.rounds(carriers, int(1.1 * WORDS_PER_FRAME), gap=(1, 5), double=0.02)
    # Withhold every release for most of a frame, then return them.
    case.run_to(carriers, 0, 4 * M.SLOT + 600, gap=(1, 5), double=0.02)
    case.set_hold(True)
    case.run_to(carriers, 0, 2 * M.SLOT + 400, gap=(1, 5), double=0.02)
    case.set_hold(False)
    case.rounds(carriers, int(1.0 * WORDS_PER_FRAME), gap=(1, 5), double=0.02)
    case.write(outdir)


def case_commit(outdir):
    case = Case("commit", 41)
    case.follow_takes = True
    carriers = list(range(8))
    offsets = [0, 130, 1000, 1771, 2600, 3333, 4400, 4999]
    start(case, carriers, offsets)
    rs = lambda n: case.rounds(carriers, n, gap=(1, 4), double=0.08)
    rs(int(0.7 * WORDS_PER_FRAME))

    def at(c, pos):
        case.run_to(carriers, c, pos, gap=(1, 4), double=0.08)

    at(0, 2000)
    case.commit(0, offset=100)  # later by 100
    at(1, 1500)
    case.commit(1, offset=30)  # earlier by 100
    at(2, 3000)
    case.commit(2, nco=0x12345678, ring=3, mask=0x5A)
    at(3, 500)
    case.commit(3, enable=0)
    at(4, 1200)
    case.commit(4, offset=3300)  # later by 700
    at(5, 1000)
    case.commit(5, offset=2633)  # earlier by 700
    at(7, 300)
    case.commit(7, fn=4000000, fload=1)
    rs(int(1.2 * WORDS_PER_FRAME))

    # A commit written between the slot 0 window opening and the boundary strobe waits a frame.
    dec = (M.FRAME - M.derive(case.model.g).decision_lead) % M.FRAME
    at(6, dec + 20)
    case.commit(6, nco=0x0BADF00D, ring=1)
    at(0, 2500)
    case.commit(3, enable=1, fn=777, fload=1)
    at(0, 1000)
    case.commit(0, offset=0)  # earlier by 100
    at(1, 4000)
    case.commit(1, offset=130, mask=0xF0)  # later by 100
    rs(int(1.2 * WORDS_PER_FRAME))

    # Random moves of +-100 and setting changes under traffic
    for _ in range(10):
        c = int(case.rng.integers(0, 8))
        at(c, int(case.rng.integers(500, 3800)))
        off = case.model.shadow[c].offset
        move = int(case.rng.choice([-100, 100]))
        case.commit(c, offset=(off + move) % M.FRAME, nco=int(case.rng.integers(0, 1 << 32)),
                    ring=int(case.rng.integers(0, 4)), enable=1,
                    mask=int(case.rng.integers(1, 256)), fload=int(case.rng.integers(0, 2)),
                    fn=int(case.rng.integers(0, 1 << 22)))
        rs(int(case.rng.integers(200, 600)))
    rs(int(0.6 * WORDS_PER_FRAME))
    case.write(outdir)


def in_order(case, carriers, first_job=0, base=(0, 0)):
    """Each carrier captures every (frame, slot) at most once and in order, and every one it
    skips is counted as suppressed or dropped."""
    skipped = 0
    for c in carriers:
        seq = [(w["frame"], w["slot"]) for w in case.model.jobs[first_job:] if w["carrier"] == c]
        for (f0, s0), (f1, s1) in zip(seq, seq[1:]):
            step = (((f1 - f0) % M.FRAME_MOD) * M.SLOTS + s1 - s0) % (M.FRAME_MOD * M.SLOTS)
            assert 0 < step < 4 * M.SLOTS, f"carrier {c}: ({f0}, {s0}) followed by ({f1}, {s1})"
            skipped += step - 1
    counts = case.model.counts
    assert skipped == counts["suppress"] - base[0] + counts["drop"] - base[1], \
        f"{skipped} windows skipped, {counts['suppress']} suppressed, {counts['drop']} dropped"


def case_moves(outdir):
    case = Case("moves", 91)
    case.follow_takes = True
    case.strobe_order = True
    carriers = [0, 3, 7, 12, 20, 27, 34]
    offsets = [0, 625, 1250, 2100, 3001, 3750, 4998]
    # Frame numbers start just below the wrap, so that moves cross it.
    case.set_global(enable=1)
    for n, (c, off) in enumerate(zip(carriers, offsets)):
        case.commit(c, enable=1, bin=c, ring=c % 4, nco=int(case.rng.integers(0, 1 << 32)),
                    offset=off, mask=0xFF, fn=M.FRAME_MOD - 4 + n % 3, fload=1)
    rs = lambda n: case.rounds(carriers, n, gap=(1, 4), double=0.05)
    rs(int(1.2 * WORDS_PER_FRAME))
    for c in carriers:
        case.set_shadow(c, fload=0)

    def at(c, ahead):
        case.run_to(carriers, c, (case.position(c) + ahead) % M.FRAME, gap=(1, 4), double=0.05)

    # Later moves are positive. An earlier move of 560 to 625 is decided while the window of
    # slot 7 is open and before some of its strobes.
    moves = [560, -560, 600, -600, 625, -625, 1300, -1300, 2000, -2000, 2499, -2499, 2500, 1,
             -1, -578, -590, 700, -1900, 2400, -2400, -1000, 1000, 3100, -3100]
    rng = case.rng
    for n, move in enumerate(moves):
        c = carriers[n % len(carriers)]
        at(c, int(rng.integers(20, 1200)))
        case.commit(c, offset=(case.model.shadow[c].offset + move) % M.FRAME)
        rs(int(rng.integers(100, 500)))
    rs(int(1.2 * WORDS_PER_FRAME))
    in_order(case, carriers)

    # Short pre-window: the decision falls on the channelizer strobe of slot 0, and early moves
    # of 615 to 622 leave NCO and resampler strobes of slot 7 owed on the take word. ENABLE
    # stays low for a frame around the change of geometry. Short windows and slower words give
    # the back end time to release a region before an early move reopens it.
    rs = lambda n: case.rounds(carriers, n, gap=(2, 8), double=0.05)
    case.set_global(enable=0)
    rs(int(0.5 * WORDS_PER_FRAME))
    case.set_global(win_pre=7, win_len=80)
    rs(int(1.1 * WORDS_PER_FRAME))
    case.set_global(enable=1)
    rs(int(0.3 * WORDS_PER_FRAME))
    first_job = len(case.model.jobs)
    base = (case.model.counts["suppress"], case.model.counts["drop"])
    for n, move in enumerate([-615, -617, -619, -620, -622, 619, -2499, 2499]):
        c = carriers[n % len(carriers)]
        case.run_to(carriers, c, (case.position(c) + int(rng.integers(20, 1200))) % M.FRAME,
                    gap=(2, 8), double=0.05)
        case.commit(c, offset=(case.model.shadow[c].offset + move) % M.FRAME)
        rs(int(rng.integers(100, 500)))
    rs(int(1.2 * WORDS_PER_FRAME))
    in_order(case, carriers, first_job, base)
    case.write(outdir)


def word_index(case):
    """Index of each word among the words of its carrier."""
    count = {}
    index = {}
    for n, v in enumerate(case.words):
        c = (v >> 218) & 0x3F
        index[n] = count.get(c, 0)
        count[c] = index[n] + 1
    return index


def steady_phase(case, carriers, first_job=0):
    """Consecutive jobs of a carrier lie as many quarter symbols apart in its words as their
    (frame, slot) distance says, whatever was disabled between them."""
    index = word_index(case)
    for c in carriers:
        jobs = [w for w in case.model.jobs[first_job:] if w["carrier"] == c]
        for w0, w1 in zip(jobs, jobs[1:]):
            slots = ((w1["frame"] - w0["frame"]) % M.FRAME_MOD) * M.SLOTS + w1["slot"] - w0["slot"]
            qsym = 2 * (index[w1["first"]] - index[w0["first"]]) + w1["half"] - w0["half"]
            assert qsym == slots * M.SLOT, \
                f"carrier {c}: ({w0['frame']}, {w0['slot']}) to ({w1['frame']}, {w1['slot']}) " \
                f"is {qsym} quarter symbols"


def case_disable(outdir):
    case = Case("disable", 101)
    carriers = [1, 6, 10, 15, 22, 29, 33]
    start(case, carriers, [0, 900, 1800, 2700, 3600, 4500, 333])
    rs = lambda n: case.rounds(carriers, n, gap=(1, 4), double=0.05)
    rs(int(1.2 * WORDS_PER_FRAME))
    for c in carriers:
        case.set_shadow(c, fload=0)

    def at(c, pos):
        case.run_to(carriers, c, pos, gap=(1, 4), double=0.05)

    def until_taken(c):
        while case.model.pending[c]:
            case.rounds(carriers, 1, gap=(1, 4), double=0.05)

    def jobs_of(c):
        return [(w["frame"], w["slot"]) for w in case.model.jobs if w["carrier"] == c]

    # Carrier 1 is disabled for one frame: the enable is written as soon as the disable is taken.
    # Carrier 6 is disabled for three frames. The window of slot 7 open at each disable finishes
    # with its job.
    at(1, 3 * M.SLOT + 100)
    case.commit(1, enable=0)
    at(6, 4 * M.SLOT + 200)
    case.commit(6, enable=0)
    until_taken(1)
    assert case.model.regions[1][1].state == M.OPEN, "carrier 1: slot 7 window not open"
    last = case.model.carriers[1].frame_next
    case.commit(1, enable=1)
    until_taken(6)
    rs(int(3.0 * WORDS_PER_FRAME))
    case.commit(6, enable=1)
    rs(int(1.3 * WORDS_PER_FRAME))
    assert (last - 1, 7) in jobs_of(1), "carrier 1: last window before the disable lost"
    assert (last, 0) not in jobs_of(1) and (last + 1, 0) in jobs_of(1), jobs_of(1)

    # The other table bank
    case.set_global(table_bank=1)
    rs(int(0.3 * WORDS_PER_FRAME))
    assert case.model.counts["suppress"] == 0, case.model.counts

    # Two carriers disabled together, one of them with an early move that is decided in slot 3
    # with its window open
    at(15, 1 * M.SLOT)
    case.commit(15, enable=0, offset=(case.model.shadow[15].offset - 1900) % M.FRAME)
    case.commit(22, enable=0)
    rs(int(1.1 * WORDS_PER_FRAME))
    skipped = case.model.counts["suppress"]
    assert skipped > 0

    # An enable combined with an early move skips windows of a disabled frame: none counted.
    # A disable that also retunes the bin.
    case.commit(10, enable=0, bin=20)
    until_taken(10)
    rs(int(0.3 * WORDS_PER_FRAME))
    at(10, 1000)
    case.commit(10, enable=1, offset=(case.model.shadow[10].offset - 2400) % M.FRAME)
    until_taken(10)
    rs(int(1.1 * WORDS_PER_FRAME))
    assert case.model.counts["suppress"] == skipped, case.model.counts
    case.commit(15, enable=1)
    case.commit(22, enable=1, mask=0x7E)
    rs(int(1.2 * WORDS_PER_FRAME))

    # Disable and enable three times on one carrier, a frame or less apart
    for _ in range(3):
        at(29, int(case.rng.integers(100, 4000)))
        case.commit(29, enable=0)
        until_taken(29)
        rs(int(case.rng.integers(50, 2000)))
        case.commit(29, enable=1)
        until_taken(29)
        rs(int(case.rng.integers(2600, 3600)))
    rs(int(0.5 * WORDS_PER_FRAME))
    steady_phase(case, [1, 6, 22, 29, 33])
    assert case.model.counts["suppress"] == skipped, case.model.counts
    case.write(outdir)


def agc_levels(case):
    """Per carrier and slot: empty, saturated and fixed levels, and one slot whose level
    alternates by frame."""
    table = {0: 1.0, 1: 4000.0, 2: 200.0, 3: 20.0, 4: 1500.0, 5: 600.0, 6: 60.0, 7: 2.0}

    def level(c, frame, slot):
        if slot == 4:
            return 1500.0 if (frame + c) % 2 else 8.0
        return table[(slot + c) % M.SLOTS]

    def clip_rate(c, frame, slot):
        return 0.3 if level(c, frame, slot) > 3000.0 else 0.0

    case.level = level
    case.clip_rate = clip_rate


def case_agc(outdir, num_ant=4, name="agc", seed=51):
    case = Case(name, seed, num_ant)
    carriers = [2, 9, 20, 33]
    agc_levels(case)
    start(case, carriers, [0, 2, 5, 7])
    rs = lambda n: case.rounds(carriers, n, gap=(1, 6), double=0.05)
    rs(int(3.2 * WORDS_PER_FRAME))
    # Changes of the AGC fields mid-slot, far from any window close
    case.run_to(carriers, 2, 3 * M.SLOT + 350, gap=(1, 6), double=0.05)
    case.set_global(agc_step=3, agc_target=40)
    rs(int(2.1 * WORDS_PER_FRAME))
    case.run_to(carriers, 2, 5 * M.SLOT + 350, gap=(1, 6), double=0.05)
    case.set_global(agc_enable=0, agc_fixed_gain=45)
    rs(int(1.1 * WORDS_PER_FRAME))
    # A fixed gain changed between a window opening and its channelizer strobe: the window
    # reports the gain the strobe carried.
    dv = M.derive(case.model.g)
    case.run_to(carriers, 2, (3 * M.SLOT - dv.pre4 + 14) % M.FRAME, gap=(1, 2), double=0.0)
    case.set_global(agc_fixed_gain=50)
    rs(int(0.3 * WORDS_PER_FRAME))
    case.run_to(carriers, 2, 1 * M.SLOT + 350, gap=(1, 6), double=0.05)
    case.set_global(agc_enable=1, agc_step=15, agc_target=0)
    rs(int(2.1 * WORDS_PER_FRAME))
    case.write(outdir)


def case_mon1(outdir):
    case = Case("mon1", 61, num_ant=1)
    carriers = [1, 4, 13, 30]
    agc_levels(case)
    case.level = lambda c, frame, slot: None if slot in (0, 3, 6) else 50.0 * (slot + 1)
    start(case, carriers, [0, 1, 2222, 4001])
    case.rounds(carriers, int(3.2 * WORDS_PER_FRAME), gap=(1, 6), double=0.1)
    case.write(outdir)


def case_reset(outdir):
    case = Case("reset", 71, quiet=6000)
    carriers = [3, 8, 12, 19, 27, 31]
    offsets = [0, 4, 8, 12, 16, 20]
    start(case, carriers, offsets)
    rs = lambda n: case.rounds(carriers, n, gap=(2, 12), double=0.05)
    rs(int(1.3 * WORDS_PER_FRAME))
    # rst_n with windows open, then a word in the first cycle after the release
    case.run_to(carriers, 3, 2 * M.SLOT + 450, gap=(2, 12), double=0.05)
    case.reset(length=5)
    case.word(3, 0)
    rs(50)
    start(case, carriers, [100, 104, 108, 112, 116, 120], fn_base=10)
    rs(int(1.4 * WORDS_PER_FRAME))
    # Soft reset: drain, clear, then a word in the first cycle after the clear
    case.run_to(carriers, 3, 5 * M.SLOT + 500, gap=(2, 12), double=0.05)
    case.set_drain(True)
    rs(30)
    case.clear()
    case.word(8, 0)
    case.set_drain(False)
    rs(int(1.3 * WORDS_PER_FRAME))
    case.write(outdir)


def case_release_fault(outdir):
    case = Case("release_fault", 81, quiet=6000)
    carriers = [0, 1]
    start(case, carriers, [0, 0])
    case.noburst = lambda w: False
    case.rounds(carriers, int(2.2 * WORDS_PER_FRAME), gap=(3, 8), double=0.0)
    # Job 2 is released twice, job 4 from both ports in one cycle, and after job 6 a free
    # region is released and read.
    case.fault_jobs = {2: 1, 4: 2, 6: 3}
    case.write(outdir)


def event_log(case, carriers):
    """Every window event of a carrier follows the one before by exactly one slot."""
    for c in carriers:
        log = [x for x in case.model.event_log if x[0] == c]
        for (_, f0, s0, _), (_, f1, s1, _) in zip(log, log[1:]):
            assert (f1, s1) == ((f0 + (s0 == 7)) % M.FRAME_MOD, (s0 + 1) % 8), \
                f"carrier {c}: window event ({f0}, {s0}) followed by ({f1}, {s1})"
        frames = [f for (_, f, s, _) in log if s == 0]
        assert len(frames) == len(set(frames)), f"carrier {c}: slot 0 twice in a frame"


def case_geometry(outdir):
    """WINDOW and GUARD changed with ENABLE low for a short time, so that points move past
    carriers in both directions."""
    case = Case("geometry", 121)
    carriers = [0, 4, 9, 16, 23, 28, 34]
    offsets = [0, 713, 1427, 2141, 2855, 3569, 4283]
    start(case, carriers, offsets)
    rs = lambda n: case.rounds(carriers, n, gap=(1, 4), double=0.05)
    rs(int(1.2 * WORDS_PER_FRAME))
    case.strobe_order = True

    def change(low, **fields):
        case.set_global(enable=0)
        case.set_global(**fields)
        distance = case.cycle + low
        while case.cycle < distance:
            case.rounds(carriers, 1, gap=(1, 4), double=0.05)
        case.set_global(enable=1)

    # Carrier 0 between the slot 0 opening of the new pre-window and its decision point, the
    # case that once decided twice in a frame, and back again, so that the decision and the
    # slot 0 opening come late.
    change(2000, win_pre=31)
    rs(int(1.0 * WORDS_PER_FRAME))
    case.run_to(carriers, 0, 4900)
    change(120, win_pre=7)
    rs(int(0.6 * WORDS_PER_FRAME))
    case.run_to(carriers, 0, 4900)
    change(150, win_pre=31)
    rs(int(1.1 * WORDS_PER_FRAME))
    # Guard strobes and the decision moved by a whole slot and back
    case.run_to(carriers, 9, 2 * M.SLOT + 300)
    change(400, guard=24)
    rs(int(0.8 * WORDS_PER_FRAME))
    case.run_to(carriers, 16, 4600)
    change(1500, guard=616, win_pre=20)
    rs(int(0.8 * WORDS_PER_FRAME))
    # A pending commit across a change, and a window opening at point 0
    case.run_to(carriers, 23, 4000)
    case.commit(23, nco=0x600DF00D, fload=0)
    change(200, win_pre=0)
    rs(int(1.1 * WORDS_PER_FRAME))
    base = case.model.counts["suppress"]
    assert base == 0, case.model.counts
    # With ENABLE high, the late openings that are due count as suppressed.
    case.run_to(carriers, 28, 3 * M.SLOT - 10)
    case.set_global(win_pre=20)
    rs(int(1.1 * WORDS_PER_FRAME))
    late = sum(1 for x in case.model.event_log if x[3] == "late")
    assert late >= 1 and case.model.counts["suppress"] == late, (late, case.model.counts)
    event_log(case, carriers)
    case.write(outdir)


def case_stall(outdir):
    """Stalls of every carrier's words: detection at 2,049 cycles, windows across the gap, the
    first word after a stall closing one window and opening another."""
    case = Case("stall", 111, quiet=8000)
    # The positions of carriers 2 and 3 are 500 quarter symbols ahead of carrier 1's, so that
    # when carrier 1's next word closes its slot 2 window, carrier 3's opens slot 4.
    carriers = [1, 2, 3, 12, 20, 34]
    offsets = [700, 200, 200, 1111, 2500, 3900]
    # A long start-up delay is no stall.
    start(case, carriers, offsets)
    case.pause(9000)
    # Every carrier sends one word a round, so that their positions keep their distances.
    rs = lambda n: case.rounds(carriers, n, gap=(1, 4), double=0.0)
    rs(int(1.3 * WORDS_PER_FRAME))
    assert case.model.counts["stall"] == 0

    # Gaps of 2,048 and 2,049 cycles between words
    case.pause(2048, 1)
    rs(40)
    assert case.model.counts["stall"] == 0
    case.pause(2049, 1)
    rs(40)
    assert case.model.counts["stall"] == 1

    # Stalls in mid-window
    case.run_to(carriers, 12, 3 * M.SLOT + 200, double=0.0)
    case.pause(3000)
    rs(int(0.4 * WORDS_PER_FRAME))
    case.run_to(carriers, 20, 5 * M.SLOT + 300, double=0.0)
    case.pause(40000)
    rs(int(0.7 * WORDS_PER_FRAME))

    # Carrier 1's first word after the stall is the last sample of its slot 2 window, and
    # carrier 3's the first sample of its slot 4 window.
    dv = M.derive(case.model.g)
    length = dv.geometry[0][0]
    close = (2 * M.SLOT - dv.pre4 + 2 * (length - 1)) % M.FRAME
    for _ in range(3 * WORDS_PER_FRAME):
        if case.position(1) == close:
            break
        case.rounds(carriers, 1, gap=(1, 4), double=0.0)
    assert case.position(1) == close
    while case.position(3) != (4 * M.SLOT - dv.pre4) % M.FRAME:
        case.word(3, 1)
    first_job = len(case.model.jobs)
    case.pause(5000)
    rs(int(0.5 * WORDS_PER_FRAME))
    flagged = {(w["carrier"], w["slot"]): w["stall"] for w in case.model.jobs[first_job:]}
    assert flagged[(1, 2)] == 1 and flagged[(3, 4)] == 0 and flagged[(3, 3)] == 1, flagged

    # A second stall before every carrier has had its word after the first
    case.pause(2500)
    case.rounds([12, 20], 3, gap=(1, 4), double=0.0)
    case.pause(2500)
    rs(int(1.0 * WORDS_PER_FRAME))

    # A soft reset during a stall, and a long gap in the drain and after the clear: one stall.
    count = case.model.counts["stall"]
    case.set_global(enable=0)
    rs(400)
    case.pause(2600)
    case.set_drain(True)
    rs(20)
    case.pause(6000)
    case.clear()
    case.pause(7000)
    case.set_drain(False)
    start(case, carriers, offsets)
    rs(int(1.2 * WORDS_PER_FRAME))
    assert case.model.counts["stall"] == count + 1, case.model.counts
    assert sum(w["stall"] for w in case.model.jobs) >= 8
    case.write(outdir)


CASES = {
    "frame": case_frame,
    "aligned": case_aligned,
    "backlog": case_backlog,
    "commit": case_commit,
    "agc": case_agc,
    "mon1": case_mon1,
    "reset": case_reset,
    "release_fault": case_release_fault,
    "moves": case_moves,
    "disable": case_disable,
    "geometry": case_geometry,
    "stall": case_stall,
}


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in CASES:
        sys.exit(f"usage: gen_sched.py {{{'|'.join(CASES)}}} OUTDIR")
    CASES[sys.argv[1]](sys.argv[2])


if __name__ == "__main__":
    main()
