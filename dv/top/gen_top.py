#!/usr/bin/env python3
"""Write the stimulus, register values and expected records of one MON1 top-level case.

usage: gen_top.py CASE OUTDIR
"""

import dataclasses
import sys

import numpy as np

import top_model as M
from pyrmodel import framing, stimulus
from pyrmodel import params as P
from pyrmodel.tables import Tables

GMSK = stimulus.GMSK
PSK8 = stimulus.PSK8
NCO_MASK = (1 << P.NCO_BITS) - 1

# Bins 0 and 32 hold DC and the band edge, so no carrier uses them.
USABLE_BINS = [b for b in range(P.NUM_BINS) if b not in (0, P.NUM_BINS // 2)]


# Loop gains as the carrier recovery document recommends them
def spec(number, bin_index, offset, slots, freq_hz=0.0, nco_hz=0.0, frame_number=0, mask=0xFF, kp=2, ki=5,
         acq_count=0, acq_kp=0):
    plan = stimulus.CarrierPlan(bin_index, offset, freq_hz, slots)
    config = P.CarrierConfig(
        enable=True, bin=bin_index, ring=number % P.MAX_ANT, loop_kp_shift=kp, loop_ki_shift=ki,
        loop_acq_count=acq_count, loop_acq_kp_shift=acq_kp,
        nco_freq=P.hz_to_nco(nco_hz) & NCO_MASK, frame_offset=offset, slot_mask=mask, frame_number=frame_number,
    )
    return M.CarrierSpec(plan, config)


def table_of(specs):
    out = [None] * P.NUM_CARRIERS
    for number, s in specs:
        out[number] = s
    return out


# The resampler moves a carrier's sampling phase by at most 16/256 sample a slot
# at the register defaults, so the cases keep each carrier within about an
# eighth of a symbol of its slot start, where that loop and the model's agree.
def random_slots(rng, frames, level=-30.0, profiles=("single",), timing=0.0, psk_boost=0.0, delay=0.0):
    """A random burst on every (frame, slot), timing within +-timing of a common delay."""
    slots = {}
    for f in range(frames):
        for s in range(P.SLOTS_PER_FRAME):
            mod = GMSK if rng.integers(2) == 0 else PSK8
            slots[(f, s)] = stimulus.SlotPlan(
                mod, int(rng.integers(P.NUM_TSC)), level + (psk_boost if mod == PSK8 else 0.0),
                str(rng.choice(profiles)), "static", timing=delay + float(rng.uniform(-timing, timing)),
            )
    return slots


def sparse_bins(rng, count):
    """Bins with at least one empty bin between carriers."""
    odd = [b for b in USABLE_BINS if b % 2 == 1]
    return [int(b) for b in rng.permutation(odd)[:count]]


# INTENT CHECKS
def no_marginal(k, res, counts):
    return counts["loose"] == 0, f"{counts['loose']} marginal records"


def model_clean(k, res, counts):
    return counts["model_errors"] == 0, f"the model has {counts['model_errors']} bit errors"


def every_slot(k, res, counts):
    seen = {}
    for job in res.jobs:
        seen.setdefault(job.carrier, []).append(job.slot.g)
    for c, gs in seen.items():
        if gs != list(range(gs[0], gs[0] + len(gs))):
            return False, f"carrier {c} misses a slot"
    return len(seen) == P.NUM_CARRIERS, f"{len(seen)} carriers have records"


# CASES
def case_directed():
    rng = np.random.default_rng(101)
    bins = sparse_bins(rng, 4)
    plans = []
    for k, (number, mod, mask) in enumerate(((0, GMSK, 0xFF), (7, PSK8, 0xFF), (19, GMSK, 0x55), (34, PSK8, 0xAA))):
        # One timing per carrier, as from one transmitter, so the timing loop settles.
        delay = (0.1, -0.12, 0.05, 0.12)[k]
        slots = {s: stimulus.SlotPlan(mod, (s + 3 * k) % P.NUM_TSC, -30.0, "single", "static",
                                      timing=delay + float(rng.uniform(-0.04, 0.04)))
                 for s in range(P.SLOTS_PER_FRAME)}
        freq = 600.0 if number == 19 else 0.0
        frame_number = {0: 100, 7: (1 << 22) - 1, 19: 12345, 34: 2000000}[number]
        plans.append((number, spec(number, bins[k], (150, 400, 700, 950)[k], slots, freq_hz=freq, nco_hz=freq,
                                   frame_number=frame_number, mask=mask)))
    return M.Case("directed", 102, table_of(plans), [M.Segment(0.5)], ebn0=30.0,
                  intent=[no_marginal, model_clean])


def case_random():
    rng = np.random.default_rng(201)
    bins = [int(b) for b in rng.permutation(USABLE_BINS)[: P.NUM_CARRIERS]]
    plans = []
    for c in range(P.NUM_CARRIERS):
        slots = random_slots(rng, 3, profiles=("single", "two_path"), timing=0.05,
                             delay=float(rng.uniform(-0.12, 0.12)))
        plans.append((c, spec(c, bins[c], int(rng.integers(128, 1300)), slots,
                              freq_hz=float(rng.uniform(-300.0, 300.0)), frame_number=int(rng.integers(1 << 22)),
                              kp=int(rng.integers(2, 4)), ki=int(rng.integers(5, 7)))))
    # The two-path bursts can move the strongest lag by five samples from slot to
    # slot, which the model's timing loop follows with long ramps, so the timing
    # loop is left out here (shift 15) and the other cases cover it.
    glob = P.GlobalConfig(timing_gain_shift=15)
    return M.Case("random", 202, table_of(plans), [M.Segment(0.5)], ebn0=20.0, glob=glob, sink_ready_low=50,
                  zero_errors=False)


def case_agc():
    """Empty slot before a saturated one, and a strong slot before an empty one."""
    rng = np.random.default_rng(301)
    bins = sparse_bins(rng, 3)
    plans = []
    for k, number in enumerate((4, 15, 27)):
        slots = {}
        for f in range(3):
            for s in range(P.SLOTS_PER_FRAME):
                mod = PSK8 if (s + k) % 2 else GMSK
                level = -30.0
                empty = s in (0, 3)
                if s == 1:
                    level = -16.0 if f == 0 else -4.0
                if s == 2:
                    level = -10.0
                slots[(f, s)] = stimulus.SlotPlan(mod, (s + k) % P.NUM_TSC, level, "single", "static", empty=empty)
        plans.append((number, spec(number, bins[k], (150, 180, 230)[k], slots, frame_number=50 * number)))

    def saturated(k, res, counts):
        ok = False
        for job in res.jobs:
            if job.slot.frame == 1 and job.slot.slot == 1:
                ok = ok or job.desc.window_clips > 0
        return ok, "no clipped window in slot 1 of frame 1"

    def gains_differ(k, res, counts):
        gain = {(j.carrier, j.slot.frame, j.slot.slot): j.desc.gain for j in res.jobs}
        for number in (4, 15, 27):
            a = gain.get((number, 1, 0))
            b = gain.get((number, 1, 1))
            c = gain.get((number, 1, 2))
            d = gain.get((number, 1, 3))
            if None in (a, b, c, d) or a == b or c == d:
                return False, f"carrier {number}: gains {a} {b} {c} {d} in frame 1 do not step at the slots"
        return True, ""

    return M.Case("agc", 302, table_of(plans), [M.Segment(1.6)], ebn0=30.0, intent=[saturated, gains_differ])


def case_bank():
    rng = np.random.default_rng(401)
    first = Tables()
    perm = np.roll(np.arange(P.NUM_TSC), 3)
    second = Tables(midambles=first.midambles[perm])
    tsc_map = [int(np.nonzero(perm == t)[0][0]) for t in range(P.NUM_TSC)]
    bins = sparse_bins(rng, 6)
    plans = []
    for k in range(6):
        number = 5 * k + 2
        slots = random_slots(rng, 2, timing=0.05)
        plans.append((number, spec(number, bins[k], 300 + 10 * k, slots, frame_number=7 * number)))

    def both_sides(k, res, counts):
        return len(res.jobs) > 30, f"{len(res.jobs)} records"

    return M.Case("bank", 402, table_of(plans), [M.Segment(1.0, events=[(0.45, "bank")])], ebn0=25.0,
                  tables=[first, second], tsc_map=tsc_map, sink_ready_low=20, intent=[both_sides])


def case_reset():
    rng = np.random.default_rng(501)
    bins = sparse_bins(rng, 6)
    plans = []
    for k in range(6):
        number = (3, 8, 12, 21, 26, 33)[k]
        slots = random_slots(rng, 2, timing=0.05)
        plans.append((number, spec(number, bins[k], int(rng.integers(128, 700)), slots,
                                   frame_number=1000 + number)))
    segments = [M.Segment(0.45, "rst"), M.Segment(0.4, "soft"), M.Segment(0.25)]
    return M.Case("reset", 502, table_of(plans), segments, ebn0=25.0, sink_ready_low=30)


def case_aligned():
    rng = np.random.default_rng(601)
    bins = [int(b) for b in rng.permutation(USABLE_BINS)[: P.NUM_CARRIERS]]
    plans = []
    for c in range(P.NUM_CARRIERS):
        plans.append((c, spec(c, bins[c], 256, random_slots(rng, 3, timing=0.05), frame_number=c)))
    # 1.1 frames hold every slot of frame 0, the last closing 47 quarter symbols into frame 1.
    return M.Case("aligned", 602, table_of(plans), [M.Segment(1.1)], ebn0=20.0, zero_errors=False,
                  intent=[every_slot])


def case_corner():
    """Frequency offsets at the pull-in edge, a weak leading tap and a same-TSC interferer."""
    rng = np.random.default_rng(701)
    bins = sparse_bins(rng, 5)
    plans = []
    edge = {3: 1000.0, 11: -1000.0}
    same = (28, 31)
    for k, number in enumerate((3, 11, 20, 28, 31)):
        slots = {}
        for s in range(P.SLOTS_PER_FRAME):
            mod = GMSK if s % 2 == 0 else PSK8
            tsc = (2 * s + k) % P.NUM_TSC
            if number == 20:
                # The strongest path of the profile lands on the slot start.
                lead = -stimulus.strongest_delay(stimulus.draw_paths(stimulus.PROFILES["weak_lead"], None, "static"), 1)
                slots[s] = stimulus.SlotPlan(mod, tsc, -30.0, "weak_lead", "static", timing=lead)
            elif number in same and s % 2:
                inter = ({"cir_db": 0.0, "tsc": tsc, "timing": 7.0, "modulation": mod},)
                slots[s] = stimulus.SlotPlan(mod, tsc, -30.0, "single", "static", interferers=inter)
            else:
                slots[s] = stimulus.SlotPlan(mod, tsc, -30.0, "single", "static")
        plans.append((number, spec(number, bins[k], (150, 300, 450, 600, 750)[k], slots,
                                   freq_hz=edge.get(number, 0.0), frame_number=3 * number)))

    # An equal-power interferer on the same TSC is flagged on about 40 % of bursts
    # with one antenna, so the case only needs some of them.
    def ambiguous(k, res, counts):
        flags = [j.result.record.ambiguous for j in res.jobs if j.carrier in same and j.slot.slot % 2]
        return sum(flags) >= 2, f"same-TSC slots ambiguous: {flags}"

    def pulled_in(k, res, counts):
        for number, hz in edge.items():
            words = [j.result.record.nco_freq for j in res.jobs if j.carrier == number]
            if len(words) < 6 or abs(P.nco_to_hz(words[-1]) - hz) > 0.5 * abs(hz):
                return False, f"carrier {number} has not moved toward {hz} Hz: {words}"
        return True, ""

    return M.Case("corner", 702, table_of(plans), [M.Segment(0.8)], ebn0=25.0, intent=[ambiguous, pulled_in])


# Enough frames that 26 carriers without a neighbour give over 2,000 bursts, so a
# block at the target is told from one at the unit's one-antenna figure.
RATES_FRAMES = 10.3


def rates_slots(rng, frames):
    """Random modulation, TSC and delay within +-8 symbols on every slot, 8PSK slots
    4.77 dB louder so that every burst has the same Eb/N0."""
    slots = {}
    for f in range(frames):
        for s in range(P.SLOTS_PER_FRAME):
            mod = GMSK if rng.integers(2) == 0 else PSK8
            level = -30.0 + (10.0 * np.log10(3.0) if mod == PSK8 else 0.0)
            slots[(f, s)] = stimulus.SlotPlan(mod, int(rng.integers(P.NUM_TSC)), level, "single", "static",
                                              timing=float(rng.uniform(-8.0, 8.0)))
    return slots


def loops_still(k, res, counts):
    worst = max(abs(job.desc.grid_phase) for job in res.jobs)
    return worst < 0.5, f"grid phase moved by {worst:.1f}/256 sample"


def case_rates():
    """Timing, modulation and TSC at Eb/N0 3 dB, every slot of all 35 carriers."""
    rng = np.random.default_rng(801)
    odd = [b for b in USABLE_BINS if b % 2 == 1]
    bins = [int(b) for b in rng.permutation(odd + [10, 22, 44])[: P.NUM_CARRIERS]]
    plans = []
    for c in range(P.NUM_CARRIERS):
        # Both loop gains are 0, so every burst reaches the sync with its carrier's offset.
        slots = rates_slots(rng, int(np.ceil(RATES_FRAMES)) + 1)
        plans.append((c, spec(c, bins[c], 256, slots, freq_hz=float(rng.uniform(-1000.0, 1000.0)), frame_number=c,
                              kp=0, ki=0)))
    glob = P.GlobalConfig(timing_gain_shift=15)
    return M.Case("rates", 802, table_of(plans), [M.Segment(RATES_FRAMES)], ebn0=3.0, glob=glob,
                  zero_errors=False, intent=[every_slot, loops_still])


def case_gate():
    """Good and low-quality bursts in turn on each carrier, with both loops running."""
    rng = np.random.default_rng(901)
    bins = sparse_bins(rng, 4)
    numbers = (6, 13, 24, 30)
    plans = []
    for k, number in enumerate(numbers):
        delay = (0.1, -0.1, 0.06, -0.06)[k]
        slots = {}
        for f in range(3):
            for s in range(P.SLOTS_PER_FRAME):
                # Odd slots are 25 dB down, at Eb/N0 0 dB and an SNR well below SYNC.loop_quality.
                level = -30.0 if s % 2 == 0 else -55.0
                mod = GMSK if (s // 2 + k) % 2 == 0 else PSK8
                slots[(f, s)] = stimulus.SlotPlan(mod, (s + k) % P.NUM_TSC, level, "single", "static",
                                                  timing=delay + float(rng.uniform(-0.03, 0.03)))
        plans.append((number, spec(number, bins[k], (160, 420, 690, 940)[k], slots,
                                   freq_hz=(700.0, -900.0, 400.0, -500.0)[k], frame_number=60 * number)))

    def gated(k, res, counts):
        for job in res.jobs:
            rec = job.result.record
            if job.slot.slot % 2 == 0 and not rec.loops_updated:
                return False, f"carrier {job.carrier} slot {job.slot.slot}: a good burst does not steer"
            if job.slot.slot % 2 == 1 and rec.loops_updated:
                return False, f"carrier {job.carrier} slot {job.slot.slot}: a weak burst steers"
        weak = [j.result.record.low_quality for j in res.jobs if j.slot.slot % 2 == 1]
        return 3 * sum(weak) >= len(weak), f"{sum(weak)} of {len(weak)} weak bursts taken as bursts of low quality"

    def pulled(k, res, counts):
        for number in numbers:
            words = [j.result.record.nco_freq for j in res.jobs if j.carrier == number]
            if len(words) < 6 or words[-1] == words[0]:
                return False, f"carrier {number}: the frequency loop did not move"
        return True, ""

    return M.Case("gate", 902, table_of(plans), [M.Segment(0.9)], ebn0=25.0, intent=[gated, pulled])


# Gaps in cycles: a short one that is never a stall, one in the middle of windows,
# and a long one whose first word after it closes a window.
SHORT_GAP = 800
MID_GAP = 6000
LONG_GAP = 40000


def case_stall():
    """Input gaps on the antenna stream, with the windows that span them flagged."""
    rng = np.random.default_rng(1001)
    bins = sparse_bins(rng, 6)
    plans = []
    for k, number in enumerate((2, 8, 13, 21, 27, 33)):
        slots = random_slots(rng, 2, timing=0.04, delay=float(rng.uniform(-0.1, 0.1)))
        plans.append((number, spec(number, bins[k], 150 + 130 * k, slots, frame_number=300 * number)))
    frame = M.samples_for(1.0)

    def nearest(res, sample):
        return min(res.jobs, key=lambda j: abs(j.desc.open_sample - sample))

    def actions(k, res, fed):
        # Short gap, at any point
        short = int(0.1 * frame)

        # Gap before the bank frame in the middle of a window
        job = nearest(res, int(0.25 * frame))
        middle = int(job.desc.newest[len(job.desc.newest) // 2]) * P.FRAME_ADVANCE

        # Gap before the bank frame of a window's last word, where that word is the
        # first output of its bank frame, so the first word after the gap closes it
        closing = None
        for job in sorted(res.jobs, key=lambda j: abs(j.desc.close_sample - int(0.45 * frame))):
            newest = job.desc.newest
            if newest[-1] > newest[-2]:
                closing = int(newest[-1]) * P.FRAME_ADVANCE
                break
        return [(short, "stall", SHORT_GAP, 0), (middle, "stall", MID_GAP, 0), (closing, "stall", LONG_GAP, 0)]

    def flagged(k, res, counts):
        spans = [j for j in res.jobs if j.desc.spans_stall]
        carriers = {j.carrier for j in spans}
        closing = [j for j in spans if j.desc.newest[-1] > j.desc.newest[-2]
                   and j.desc.newest[-1] * P.FRAME_ADVANCE == max(a[0] for a in actions(k, res, 0))]
        ok = len(carriers) == 6 and len(closing) >= 1
        return ok, f"{len(spans)} windows span a stall on {len(carriers)} carriers, {len(closing)} closed by its first word"

    return M.Case("stall", 1002, table_of(plans), [M.Segment(0.6)], ebn0=25.0, actions=actions, stall_checks=True,
                  intent=[flagged])


# ENABLE AND DISABLE
def decision_sample(offset, frame, glob):
    """Input sample of the commit decision before a frame: the slot 0 window opening."""
    return M.opening_sample(framing.slot_timing(frame * P.SLOTS_PER_FRAME, offset, glob).first_sample)


def retunes(commits, offset_of, glob):
    """A commit that changes the enable bit restarts the carrier's frequency loop at
    the decision that takes it. The testbench rebuilds the loop from there."""
    out = []
    for number, changes in commits.items():
        enabled = True
        for frame_index, enable in sorted(changes):
            if enable != enabled:
                out.append((decision_sample(offset_of[number], frame_index, glob), "retune", number,
                            frame_index * P.SLOTS_PER_FRAME))
            enabled = enable
    return out


def case_enable():
    """Carriers disabled for part of a frame and for several frames, a disable undone
    before its commit is taken, and a carrier disabled to the end."""
    rng = np.random.default_rng(1101)
    bins = sparse_bins(rng, 6)
    numbers = (4, 10, 17, 23, 29, 33)
    offsets = [150 + 130 * k for k in range(6)]
    plans = []
    for k, number in enumerate(numbers):
        slots = random_slots(rng, 5, timing=0.04, delay=float(rng.uniform(-0.1, 0.1)))
        plans.append((number, spec(number, bins[k], offsets[k], slots, frame_number=400 * number + 7)))
    glob = P.GlobalConfig(timing_gain_shift=15)
    frame = M.samples_for(1.0)
    on = {number: M.set_ctrl(s.config) for number, s in plans}
    off = {number: value & ~1 for number, value in on.items()}
    offset_of = dict(zip(numbers, offsets))

    def at(number, frame_index, fraction):
        return decision_sample(offset_of[number], frame_index, glob) + int(fraction * frame)

    # Carrier 4 off for frame 1, its enable written 0.3 frame after the disable is taken.
    # Carrier 10 off for frames 1 and 2. Carrier 17 disabled and set back before the
    # decision, so only the commit is taken. Carrier 33 off from frame 1 to the end.
    commits = {4: [(1, False), (2, True)], 10: [(1, False), (3, True)], 17: [(1, True)], 33: [(1, False)]}

    def actions(k, res, fed):
        return [
            (at(4, 1, -0.5), "carrier", 4, off[4]),
            (at(4, 1, 0.1), "active", 4, off[4]),
            (at(4, 1, 0.3), "carrier", 4, on[4]),
            (at(4, 2, 0.1), "active", 4, on[4]),
            (at(10, 1, -0.45), "carrier", 10, off[10]),
            (at(10, 1, 0.15), "active", 10, off[10]),
            (at(10, 2, 0.5), "carrier", 10, on[10]),
            (at(10, 3, 0.1), "active", 10, on[10]),
            (at(17, 1, -0.6), "carrier", 17, off[17]),
            (at(17, 1, -0.3), "shadow", 17, on[17]),
            (at(17, 1, 0.2), "active", 17, on[17]),
            (at(33, 1, -0.4), "carrier", 33, off[33]),
            (at(33, 1, 0.25), "active", 33, off[33]),
        ] + retunes(commits, offset_of, glob)

    def followed(k, res, counts):
        got = {}
        for job in res.jobs:
            got.setdefault(job.carrier, []).append(job.slot.g)
        frames_of = {c: sorted({g // P.SLOTS_PER_FRAME for g in gs}) for c, gs in got.items()}
        want = {4: [0, 2, 3], 10: [0, 3], 17: [0, 1, 2, 3], 33: [0]}
        for number, frames_wanted in want.items():
            if frames_of.get(number, [])[: len(frames_wanted)] != frames_wanted:
                return False, f"carrier {number} has records in frames {frames_of.get(number)}"
        # The window of slot 7 before each disable must give its record.
        for number in (4, 10, 33):
            if 7 not in got[number]:
                return False, f"carrier {number}: no record for slot 7 before the disable"
        flagged = [(j.carrier, j.slot.g) for j in res.jobs if j.result.record.settings_changed]
        return len(flagged) == 6 + 3, f"settings-changed records {flagged}"

    return M.Case("enable", 1102, table_of(plans), [M.Segment(3.45)], ebn0=25.0, glob=glob, actions=actions,
                  commits=commits, intent=[followed])


# A WINDOW change from pre 20 to pre 12 symbols moves every opening point and the
# decision 32 quarter symbols later. It is written just after one carrier's decision,
# where a second decision in the same frame would count phantom suppressions.
GEOMETRY_PRE = 12
GEOMETRY_HOLD = 120  # input samples with ENABLE low, about 3,400 cycles
GEOMETRY_MARGIN = 24


def quiet_after_decision(offsets, frame_index, glob, new):
    """First input sample after a carrier's decision before the frame from which ENABLE
    can stay low with no window opening, in the old or the new geometry, near it.
    Carriers are tried in the order given."""
    points = []
    for offset in offsets:
        for g in range(3 * P.SLOTS_PER_FRAME):
            for settings in (glob, new):
                points.append(M.opening_sample(framing.slot_timing(g, offset, settings).first_sample))
    for offset in offsets:
        decision = decision_sample(offset, frame_index, glob)
        for step in range(GEOMETRY_MARGIN, 200, 8):
            candidate = decision + step
            lo, hi = candidate - GEOMETRY_MARGIN, candidate + GEOMETRY_HOLD + GEOMETRY_MARGIN
            if not any(lo <= p <= hi for p in points):
                return candidate
    raise SystemExit("no quiet point after a decision")


def case_geometry():
    """ENABLE low for a short time around a WINDOW change, with nothing lost or counted."""
    rng = np.random.default_rng(1201)
    bins = sparse_bins(rng, 6)
    offsets = [150 + 130 * k for k in range(6)]
    plans = []
    for k, number in enumerate((1, 6, 14, 19, 26, 31)):
        slots = random_slots(rng, 3, timing=0.04, delay=float(rng.uniform(-0.1, 0.1)))
        plans.append((number, spec(number, bins[k], offsets[k], slots, frame_number=500 * number + 3)))
    glob = P.GlobalConfig(timing_gain_shift=15)
    new = dataclasses.replace(glob, win_pre=GEOMETRY_PRE)
    start = quiet_after_decision(offsets, 1, glob, new)
    window = GEOMETRY_PRE | glob.win_len << 8

    def actions(k, res, fed):
        return [(start, "geometry", window, glob.guard_point)]

    return M.Case("geometry", 1202, table_of(plans), [M.Segment(1.5)], ebn0=25.0, glob=glob, actions=actions,
                  geometry=M.Geometry(start, GEOMETRY_HOLD, new))


# The first decision after the start comes before frame 1, about one frame in, so a
# carrier's first record after a commit taken there closes 0.17 frame into the run.
DISABLE_FRAMES = 1.18


# The disable case of both builds: carriers, commits, level changes and checks. Both
# builds' generators draw their own slots and call disable_schedule on the plans.
DISABLE_NUMBERS = (5, 12, 18, 25, 30)
DISABLE_OFFSETS = [128 + 12 * k for k in range(5)]


def disable_schedule(plans, offsets, glob):
    """Levels, commits, register actions and intent checks of the disable case."""
    # The empty slot 0 of carrier 25 takes its gain up by a whole step, so the
    # saturated burst in slot 0 of frame 1 clips. Carrier 30 has a strong slot before
    # an empty one.
    levels = {25: {(0, 0): None, (1, 0): -4.0}, 30: {(0, 2): -10.0, (0, 3): None}}
    for number, carrier in plans:
        for key, level in levels.get(number, {}).items():
            old = carrier.plan.slots[key]
            carrier.plan.slots[key] = (dataclasses.replace(old, empty=True) if level is None
                                       else dataclasses.replace(old, level_db=level))
    frame = M.samples_for(1.0)
    fed = M.samples_for(DISABLE_FRAMES)
    on = {number: M.set_ctrl(s.config) for number, s in plans}
    off = {number: value & ~1 for number, value in on.items()}
    offset_of = dict(zip(DISABLE_NUMBERS, offsets))

    def at(number, frame_index, fraction):
        return decision_sample(offset_of[number], frame_index, glob) + int(fraction * frame)

    # Carrier 5 is disabled from frame 1. Carrier 12 is disabled and set back in the
    # shadow set, so only the commit is taken. Carrier 18 is disabled by the commit
    # that starts the run and enabled from frame 1.
    commits = {5: [(1, False)], 12: [(1, True)], 18: [(0, False), (1, True)]}

    def actions(k, res, fed):
        return [
            (0, "carrier", 18, off[18]),
            (at(18, 1, -0.5), "carrier", 18, on[18]),
            (at(18, 1, 0.08), "active", 18, on[18]),
            (at(5, 1, -0.45), "carrier", 5, off[5]),
            (at(5, 1, 0.06), "active", 5, off[5]),
            (at(12, 1, -0.6), "carrier", 12, off[12]),
            (at(12, 1, -0.3), "shadow", 12, on[12]),
            (at(12, 1, 0.07), "active", 12, on[12]),
        ] + retunes(commits, offset_of, glob)

    # The MON4 generator passes its case as a fourth argument, which these ignore.
    def followed(k, res, counts, *_):
        got = {}
        for job in res.jobs:
            if job.desc.close_sample + M.END_MARGIN <= fed:
                got.setdefault(job.carrier, []).append(job.slot.g)
        frames_of = {c: sorted({g // P.SLOTS_PER_FRAME for g in gs}) for c, gs in got.items()}
        want = {5: [0], 12: [0, 1], 18: [1], 25: [0, 1], 30: [0, 1]}
        for number, frames_wanted in want.items():
            if frames_of.get(number) != frames_wanted:
                return False, f"carrier {number} has required records in frames {frames_of.get(number)}"
        if 7 not in got[5]:
            return False, "carrier 5: no record for slot 7 before the disable"
        flagged = sorted((j.carrier, j.slot.g) for j in res.jobs if j.result.record.settings_changed)
        wanted = [(5, 0), (12, 0), (12, 8), (18, 8), (25, 0), (30, 0)]
        return flagged == wanted, f"settings-changed records {flagged}"

    def saturated(k, res, counts, *_):
        clips = {(j.carrier, j.slot.g): j.desc.window_clips for j in res.jobs}
        gains = {(j.carrier, j.slot.g): j.desc.gain for j in res.jobs}
        ok = clips.get((25, 8), 0) > 0 and gains.get((25, 8), 0) > gains.get((25, 0), 0)
        return ok, f"carrier 25: {clips.get((25, 8))} clipped in frame 1, gains {gains.get((25, 0))} to {gains.get((25, 8))}"

    return commits, actions, [followed, saturated]


def case_disable():
    """A disable, an enable and a commit of unchanged settings, all taken at the
    decision before frame 1, beside empty and saturated slots."""
    rng = np.random.default_rng(1301)
    bins = sparse_bins(rng, 5)
    offsets = DISABLE_OFFSETS
    plans = []
    for k, number in enumerate(DISABLE_NUMBERS):
        slots = random_slots(rng, 2, timing=0.04, delay=float(rng.uniform(-0.1, 0.1)))
        plans.append((number, spec(number, bins[k], offsets[k], slots, frame_number=700 * number + 11)))

    glob = P.GlobalConfig(timing_gain_shift=15)
    commits, actions, intent = disable_schedule(plans, offsets, glob)

    return M.Case("disable", 1302, table_of(plans), [M.Segment(DISABLE_FRAMES)], ebn0=25.0, glob=glob,
                  actions=actions, commits=commits, intent=intent)


def case_window():
    """The WINDOW change of the geometry case within one frame, written just after the
    decision before frame 0 of a carrier that starts half a frame in."""
    rng = np.random.default_rng(1401)
    bins = sparse_bins(rng, 6)
    offsets = [150 + 130 * k for k in range(5)] + [1500]
    plans = []
    for k, number in enumerate((2, 9, 15, 20, 27, 32)):
        slots = random_slots(rng, 2, timing=0.04, delay=float(rng.uniform(-0.1, 0.1)))
        plans.append((number, spec(number, bins[k], offsets[k], slots, frame_number=600 * number + 5)))
    glob = P.GlobalConfig(timing_gain_shift=15)
    new = dataclasses.replace(glob, win_pre=GEOMETRY_PRE)
    start = quiet_after_decision(offsets[::-1], 0, glob, new)
    window = GEOMETRY_PRE | glob.win_len << 8

    def actions(k, res, fed):
        return [(start, "geometry", window, glob.guard_point)]

    return M.Case("window", 1402, table_of(plans), [M.Segment(0.55)], ebn0=25.0, glob=glob, actions=actions,
                  geometry=M.Geometry(start, GEOMETRY_HOLD, new))


# The front end's full rate: every sample is offered at once and tready paces the input.
FULL_RATE = (0, 1)


def case_shortwindow():
    """Consecutive slots captured through a window that closes before the strobe that
    applies the previous slot's loop estimates, with both loops running."""
    rng = np.random.default_rng(1501)
    plans = []
    # Carrier 8 takes the acquisition gear, carrier 9 the plain loop.
    layout = ((8, 10, 210, 600.0, (0.15, 0.35), dict(kp=6, ki=13, acq_count=6, acq_kp=2)),
              (9, 30, 530, -500.0, (-0.35, -0.15), dict(kp=2, ki=5)))
    for number, bin_index, offset, hz, (low, high), gains in layout:
        slots = {}
        for f in range(2):
            for s in range(P.SLOTS_PER_FRAME):
                slots[(f, s)] = stimulus.SlotPlan(GMSK, int(rng.integers(P.NUM_TSC)), -30.0, "single", "static",
                                                  timing=float(rng.uniform(low, high)))
        plans.append((number, spec(number, bin_index, offset, slots, freq_hz=hz, frame_number=80 * number,
                                   **gains)))
    glob = P.GlobalConfig(win_pre=20, win_len=140, guard_point=616, timing_gain_shift=2, timing_ramp_max=16)

    def closes_early(k, res, counts):
        for job in res.jobs:
            later = framing.slot_timing(job.desc.g + 1, case_offsets[job.carrier], glob)
            if later.last_sample >= later.strobe_close:
                return False, f"carrier {job.carrier}: the window of slot {job.desc.g + 1} closes after its strobe"
        return True, ""

    def steered(k, res, counts):
        for number in (8, 9):
            jobs = [j for j in res.jobs if j.carrier == number]
            gs = [j.desc.g for j in jobs]
            updated = sum(j.result.record.loops_updated for j in jobs)
            words = {j.result.record.nco_freq for j in jobs}
            if gs != list(range(gs[0], gs[0] + len(gs))) or len(gs) < 7:
                return False, f"carrier {number}: slots {gs} are not consecutive"
            if updated < len(jobs) - 1 or len(words) < len(jobs) - 2:
                return False, f"carrier {number}: {updated} of {len(jobs)} bursts steer, {len(words)} NCO words"
        return True, ""

    case_offsets = {number: offset for number, _, offset, _, _, _ in layout}
    return M.Case("shortwindow", 1502, table_of(plans), [M.Segment(1.4)], ebn0=30.0, glob=glob,
                  cadence=FULL_RATE, intent=[closes_early, steered])


# Gaps of tvalid low at the full rate, in cycles. Each starts a few samples after the
# bank frame of a window's first sample is complete, so that no input arrives while
# that window starts, where the other windows start with the front end full.
FAST_GAP = 6000
FAST_GAP_POINTS = (0.1, 0.3, 0.48, 0.66)  # frame position of the window at each gap
FAST_GAP_LEADS = (0, 8, 20, 40)  # input samples taken after that bank frame before the gap


def case_fastinput():
    """Eight carriers on every slot at the front end's full rate, with input gaps, so
    that the front end holds a backlog of samples that each gap empties."""
    rng = np.random.default_rng(1601)
    bins = sparse_bins(rng, 8)
    numbers = (3, 8, 13, 18, 22, 27, 30, 34)
    plans = []
    for k, number in enumerate(numbers):
        slots = random_slots(rng, 2, timing=0.04, delay=float(rng.uniform(-0.1, 0.1)))
        plans.append((number, spec(number, bins[k], 140 + 78 * k, slots, frame_number=900 * number + 1)))
    frame = M.samples_for(1.0)

    def actions(k, res, fed):
        out = []
        for point, lead in zip(FAST_GAP_POINTS, FAST_GAP_LEADS):
            job = min(res.jobs, key=lambda j: abs(j.desc.open_sample - point * frame))
            out.append((job.desc.open_sample + 1 + lead, "stall", FAST_GAP, 0))
        return out

    def covered(k, res, counts):
        spans = [j for j in res.jobs if j.desc.spans_stall]
        carriers = {j.carrier for j in res.jobs}
        per = min(sum(1 for j in res.jobs if j.carrier == c) for c in numbers)
        return len(carriers) == 8 and per >= 4 and len(spans) >= 8, \
            f"{len(carriers)} carriers, at least {per} records each, {len(spans)} windows span a gap"

    return M.Case("fastinput", 1602, table_of(plans), [M.Segment(0.85)], ebn0=25.0, cadence=FULL_RATE,
                  actions=actions, intent=[covered])


# LATE5 AND URBAN6 CASES
# 8PSK through a multipath profile at Es/N0 30 dB, the 0 dB path moved across the
# search from slot to slot. Both builds share the carriers, the slots and the checks,
# and the urban6 cases take the late5 carriers, level and settings.
LATE5_NUMBERS = (5, 18, 31, 9, 22, 0)
LATE5_BINS = (3, 8, 13, 18, 23, 28)
LATE5_OFFSETS = tuple(140 + 40 * k for k in range(6))
LATE5_EMPTY = (1, 4, 2, 5, 3, 6)  # slot left empty in every frame
LATE5_MAIN = (3.0, 5.0, 6.5, 7.5, 8.0)  # symbols from the slot start to the 0 dB path
LATE5_LEVEL = 20.0 * np.log10(2771.0 / 32768.0)
LATE5_FRAMES = 1.0
LATE5_GLOB = P.GlobalConfig(agc_enable=False, agc_fixed_gain=24)
LATE5_MIN_BURSTS = 5  # required bursts at each position of the 0 dB path

# The urban6 0 dB path rises from slot to slot after the empty slot, so that a
# channel reaching 11.7 symbols late never runs into an early burst in the next slot.
# The earliest position is -4 symbols because an 8PSK burst more than about 5 symbols
# early loses its first bits on any profile, which is not what these cases test.
URBAN6_MAIN = (-4.0, -2.0, 0.0, 2.0, 4.0, 6.0, 7.5)
URBAN6_FRAMES = 1.0

# 8PSK at Es/N0 30 dB has a symbol error rate far below 1e-6, so a burst detected as
# sent may have at most one wrong bit, and at least 95 % of the bursts must be
# detected as sent.
LATE5_BURST_ERRORS = 1
LATE5_DETECTED_PPM = 950_000


def main_delay(profile):
    powers = stimulus.PROFILES[profile].powers_db
    return stimulus.PROFILES[profile].delays[int(np.argmax(powers))]


def placed_slots(rng, k, frames, profile, main_of):
    """An 8PSK burst of random TSC in every slot but one a frame, each path with its
    own random phase, the 0 dB path main_of(frame, slot) symbols after the slot start."""
    slots = {}
    delay = main_delay(profile)
    for f in range(frames):
        for s in range(P.SLOTS_PER_FRAME):
            slots[(f, s)] = stimulus.SlotPlan(PSK8, int(rng.integers(P.NUM_TSC)), LATE5_LEVEL, profile, "phase",
                                              timing=main_of(f, s) - delay, empty=s == LATE5_EMPTY[k])
    return slots


def placed_positions(plans, frames, profile, mains):
    """Intent check: enough required bursts at every position of the 0 dB path."""
    fed = M.samples_for(frames)
    delay = main_delay(profile)

    def placed(k, res, counts, *_):
        count = {main: 0 for main in mains}
        for job in res.jobs:
            slot = plans[job.carrier].plan.plan_for(job.slot.frame, job.slot.slot)
            if slot is not None and not slot.empty and job.desc.close_sample + M.END_MARGIN <= fed:
                count[round(slot.timing + delay, 6)] += 1
        few = {main: n for main, n in count.items() if n < LATE5_MIN_BURSTS}
        return not few, f"required bursts by position of the 0 dB path {count}"

    return placed


def late5_slots(rng, k, frames):
    def main_of(f, s):
        return LATE5_MAIN[(f * P.SLOTS_PER_FRAME + s + k) % len(LATE5_MAIN)]

    return placed_slots(rng, k, frames, "late5", main_of)


def late5_positions(plans, frames):
    return placed_positions(plans, frames, "late5", LATE5_MAIN)


def urban6_slots(rng, k, frames):
    def main_of(f, s):
        rank = (s - LATE5_EMPTY[k] - 1) % P.SLOTS_PER_FRAME
        return URBAN6_MAIN[min(rank, len(URBAN6_MAIN) - 1)]

    return placed_slots(rng, k, frames, "urban6", main_of)


def urban6_positions(plans, frames):
    return placed_positions(plans, frames, "urban6", URBAN6_MAIN)


def placed_case(name, seed, slots_of, positions_of, frames):
    rng = np.random.default_rng(seed)
    plans = []
    for k, number in enumerate(LATE5_NUMBERS):
        slots = slots_of(rng, k, int(np.ceil(frames)) + 1)
        plans.append((number, spec(number, LATE5_BINS[k], LATE5_OFFSETS[k], slots, frame_number=90 * number)))
    carriers = table_of(plans)
    return M.Case(name, seed + 1, carriers, [M.Segment(frames)], ebn0=30.0, level=LATE5_LEVEL,
                  glob=LATE5_GLOB, cadence=FULL_RATE, both_banks=True, burst_errors=LATE5_BURST_ERRORS,
                  detected_ppm=LATE5_DETECTED_PPM, intent=[positions_of(carriers, frames)])


def case_late5():
    """8PSK on the late5 profile at Es/N0 30 dB, six carriers at the front end's full rate."""
    return placed_case("late5", 1701, late5_slots, late5_positions, LATE5_FRAMES)


def case_urban6():
    """As the late5 case on the urban6 profile."""
    return placed_case("urban6", 1801, urban6_slots, urban6_positions, URBAN6_FRAMES)


CASES = {
    "directed": case_directed,
    "random": case_random,
    "agc": case_agc,
    "bank": case_bank,
    "reset": case_reset,
    "aligned": case_aligned,
    "corner": case_corner,
    "rates": case_rates,
    "gate": case_gate,
    "stall": case_stall,
    "enable": case_enable,
    "geometry": case_geometry,
    "disable": case_disable,
    "window": case_window,
    "shortwindow": case_shortwindow,
    "fastinput": case_fastinput,
    "late5": case_late5,
    "urban6": case_urban6,
}


def main():
    args = [a for a in sys.argv[1:] if a != "--windows"]
    if len(args) != 2 or args[0] not in CASES:
        sys.exit(f"usage: gen_top.py {{{'|'.join(CASES)}}} OUTDIR [--windows]")
    M.generate(CASES[args[0]](), args[1], "--windows" in sys.argv[1:])


if __name__ == "__main__":
    main()
