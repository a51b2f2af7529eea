#!/usr/bin/env python3
"""Write the stimulus, register values, ring plan and expected records of one MON4 top-level case.

usage: gen_mon4.py CASE OUTDIR [--records]

--records also writes the model's own record bytes (seg*_records.txt), with which
the testbench can be run against a stand-in for the block.
"""

import dataclasses
import os
import sys
from dataclasses import dataclass, field

import numpy as np

import top_model as M
from gen_top import (DISABLE_FRAMES, DISABLE_NUMBERS, DISABLE_OFFSETS, FULL_RATE, GEOMETRY_HOLD, GEOMETRY_PRE,
                     LATE5_BINS, LATE5_BURST_ERRORS, LATE5_DETECTED_PPM, LATE5_FRAMES, LATE5_GLOB, LATE5_LEVEL,
                     LATE5_NUMBERS, LATE5_OFFSETS, URBAN6_FRAMES, disable_schedule, late5_positions,
                     late5_slots, quiet_after_decision, urban6_positions, urban6_slots)
from pyrmodel import channelizer, hexio, stimulus, toplevel
from pyrmodel import params as P
from pyrmodel.tables import Tables

GMSK = stimulus.GMSK
PSK8 = stimulus.PSK8
ANTENNAS = 4
NCO_MASK = (1 << P.NCO_BITS) - 1
SLOT_BYTES = 512
FIELD_NOISE = 32  # noise of the first measurement set in an "R" line, counted without the "R"

# Bins 0 and 32 hold DC and the band edge, so no carrier uses them.
USABLE_BINS = [b for b in range(P.NUM_BINS) if b not in (0, P.NUM_BINS // 2)]

# Input samples from a window's close until its record can have reached the DMA:
# four back-end stages of at most 4,000 cycles each and the output queue, with room.
RECORD_LAG = 3000

# Cycle watchdog of a run: the input at the nominal rate with a quarter to spare, the
# input gaps, and per segment the set-up, the drain and the wait for the last records.
CYCLE_SLACK = 1.25
SEGMENT_CYCLES = 1_200_000

# A case at the front end's full rate is given the nominal rate's budget.
NOMINAL_CYCLES = 225 / 8

# Staggered antennas: each antenna's lag behind the nominal rate wanders up to the
# first figure in cycles, with random tvalid gaps of up to the second after a
# transfer. 500 cycles mostly keeps the antennas within the bounded mode's lead,
# and 1,500 cycles (53 samples) takes the leaders to the FIFO bound of 32.
BOUNDED = ("bounded", 500, 40)
BEYOND = ("beyond", 1500, 100)

# Samples of the next segment left in each antenna's FIFO at a soft reset, one of
# them full. Antenna 0 gets none, so nothing is joined before the reset.
PRELOAD = (0, 32, 17, 5)


# CASE DESCRIPTION
@dataclass
class Ring:
    base: int  # byte address, 512-byte aligned
    log2_slots: int
    enabled: bool = True


@dataclass
class Mon4Case:
    name: str
    seed: int
    carriers: list  # CarrierSpec per carrier number, or None
    segments: list  # top_model.Segment; events are (frame position, kind, ring)
    rings: list
    ebn0: float = 25.0
    level: float = -30.0
    glob: P.GlobalConfig = field(default_factory=P.GlobalConfig)
    cadence: tuple = (225, 8)
    mem_random: int = 0  # percent of cycles with a memory ready or response held back
    zero_errors: bool = True
    drop_free: bool = True
    intent: list = field(default_factory=list)
    actions: object = None  # register writes, input gaps and antenna modes: f(segment, result, fed) gives (sample, kind, first, second)
    stall_checks: bool = False
    preload: tuple = None  # samples per antenna left in the FIFOs at each soft reset
    commits: dict = None  # carrier -> (frame, enable) commits after the start
    geometry: object = None  # top_model.Geometry
    expect_suppress: int = 0  # SUPPRESS_COUNT at the end of a drained segment
    tables: object = None  # table bank loaded before the run, the default Tables() when None
    ambiguous_ppm: int = -1  # most ambiguous flags per million bursts, -1 unchecked
    error_ppm: int = -1  # most bit errors per million bits on correctly detected bursts, -1 unchecked
    both_banks: bool = False  # the tables also go into the idle bank 0
    burst_errors: int = -1  # most wrong hard bits in one burst detected as sent, -1 unchecked
    detected_ppm: int = -1  # least bursts detected as sent per million sent, -1 unchecked


def spec(number, bin_index, offset, slots, ring, freq_hz=0.0, nco_hz=0.0, frame_number=0, mask=0xFF, kp=2, ki=5):
    plan = stimulus.CarrierPlan(bin_index, offset, freq_hz, slots)
    config = P.CarrierConfig(
        enable=True, bin=bin_index, ring=ring, loop_kp_shift=kp, loop_ki_shift=ki,
        nco_freq=P.hz_to_nco(nco_hz) & NCO_MASK, frame_offset=offset, slot_mask=mask, frame_number=frame_number,
    )
    return M.CarrierSpec(plan, config)


def table_of(specs):
    out = [None] * P.NUM_CARRIERS
    for number, s in specs:
        out[number] = s
    return out


def sparse_bins(rng, count):
    """Bins with at least one empty bin between carriers."""
    odd = [b for b in USABLE_BINS if b % 2 == 1]
    return [int(b) for b in rng.permutation(odd)[:count]]


def random_slots(rng, frames, level=-30.0, timing=0.05, delay=0.0, angle=0.0, interferer=None):
    """A random burst on every (frame, slot), one transmitter direction per carrier."""
    slots = {}
    for f in range(frames):
        for s in range(P.SLOTS_PER_FRAME):
            mod = GMSK if rng.integers(2) == 0 else PSK8
            tsc = int(rng.integers(P.NUM_TSC))
            inter = ()
            if interferer is not None:
                other = int((tsc + 1 + rng.integers(P.NUM_TSC - 1)) % P.NUM_TSC)
                inter = (dict(interferer, tsc=other, modulation=mod),)
            slots[(f, s)] = stimulus.SlotPlan(
                mod, tsc, level, "single", "static", angle=angle,
                timing=delay + float(rng.uniform(-timing, timing)), interferers=inter,
            )
    return slots


# MEASUREMENTS
def measurements(res, truth_bits, gain):
    rec = res.record
    errors = -1
    if truth_bits is not None and len(rec.hard_bits) == len(truth_bits):
        errors = int(np.sum(np.asarray(rec.hard_bits) != np.asarray(truth_bits)))
    return [rec.timing, rec.snr, rec.cir, rec.noise, rec.evm, min(rec.training_errors, 255), rec.freq_error, errors]


def alternative_sets(job, truth_bits, tables, cfg):
    """Measurement sets of every result that top_model.placements() gives, the model's
    own first, each as [timing low, timing high] and the fields of measurements()
    after its timing."""
    sets = []
    for code, result in M.placements(job, tables, cfg):
        M.merge_sets(sets, code, measurements(result, truth_bits, job.desc.gain)[1:])
        if len(sets) >= M.MAX_ALTERNATIVES:
            break
    return sets


def truth_emitter(truth, rec):
    """The emitter the record decoded: the one on the detected TSC and modulation,
    else the wanted one. An equal-power interferer on another TSC can win the sync."""
    if truth is None or truth.plan.empty or not truth.emitters:
        return None
    for em in truth.emitters:
        if em.burst.tsc == rec.tsc and em.burst.modulation == rec.modulation:
            return em
    return truth.emitters[0]


def record_lines(job, required, truth, tables, cfg):
    rec = job.result.record
    desc = job.desc
    res = job.result
    flags = rec.flags & ~(1 << 2 | 1 << 6)
    if desc.window_clips:
        flags |= 1 << 2
    if getattr(desc, "spans_stall", False):
        flags |= 1 << 6
    em = truth_emitter(truth, rec)
    bits = em.burst.bits if em is not None else None
    sets = [[rec.timing, rec.timing, rec.snr, rec.cir, 0, rec.evm, 0, rec.freq_error, -1]]
    if res.chan is not None:
        sets = alternative_sets(job, bits, tables, cfg)
    truth_fields = [0, 0, 0, 0]
    truth_bits = "-"
    if em is not None:
        delay = stimulus.strongest_delay(em.paths, ANTENNAS)
        code = int(round(2.0 * (em.timing + delay) * P.TIME_FRAC))
        truth_fields = [1, int(em.burst.modulation != GMSK), em.burst.tsc, code]
        truth_bits = M.bit_string(em.burst.bits)
    head = [
        int(required), rec.carrier, rec.frame, rec.slot, desc.g, rec.length, rec.num_taps, rec.tsc,
        int(rec.modulation != GMSK), rec.ring, flags, rec.gain, desc.window_clips, rec.sequence,
        rec.timestamp, rec.nco_freq & 0xFFFFFFFF, int(round(desc.grid_phase)), rec.timing, rec.power,
        M.power_tolerance(res), len(rec.soft),
        desc.close_sample, M.loose_bits(res, cfg, desc.window_clips),
    ] + truth_fields + [len(sets)]
    for fields in sets:
        head += fields
    soft = " ".join(str(int(v)) for v in rec.soft) if len(rec.soft) else "-"
    hard = M.bit_string(rec.hard_bits) if len(rec.soft) else "-"
    lines = ["R " + " ".join(str(int(v)) for v in head), soft, hard, truth_bits]
    if cfg.integer_back_end:
        lines.append(M.exact_line(res, cfg))
    return lines, (em is not None and len(rec.soft) == len(em.burst.bits))


# INTENT CHECKS
def no_marginal(k, res, counts, case):
    return counts["loose"] == 0, f"{counts['loose']} marginal records"


def model_clean(k, res, counts, case):
    return counts["model_errors"] == 0, f"the model has {counts['model_errors']} bit errors"


def records_on(res, ring, lo, hi, configs):
    return [j for j in res.jobs if configs[j.carrier].ring == ring and lo <= j.desc.close_sample < hi]


def event_spans(case, k, kind_open, kind_close):
    """(ring, open sample, close sample) for each pair of events of one segment."""
    opened = {}
    spans = []
    for pos, kind, ring in case.segments[k].events:
        sample = M.samples_for(pos)
        if kind in kind_open:
            opened[ring] = sample
        elif kind == kind_close and ring in opened:
            spans.append((ring, opened.pop(ring), sample))
    return spans


# CASES
def case_directed():
    rng = np.random.default_rng(1101)
    bins = sparse_bins(rng, 4)
    plans = []
    for k, (number, mod, mask) in enumerate(((0, GMSK, 0xFF), (7, PSK8, 0xFF), (19, GMSK, 0x55), (34, PSK8, 0xAA))):
        delay = (0.1, -0.12, 0.05, 0.12)[k]
        angle = (0.0, 25.0, -35.0, 50.0)[k]
        slots = {s: stimulus.SlotPlan(mod, (s + 3 * k) % P.NUM_TSC, -30.0, "single", "static", angle=angle,
                                      timing=delay + float(rng.uniform(-0.04, 0.04)))
                 for s in range(P.SLOTS_PER_FRAME)}
        freq = 600.0 if number == 19 else 0.0
        frame_number = {0: 100, 7: (1 << 22) - 1, 19: 12345, 34: 2000000}[number]
        plans.append((number, spec(number, bins[k], (150, 400, 700, 950)[k], slots, ring=k, freq_hz=freq,
                                   nco_hz=freq, frame_number=frame_number, mask=mask)))
    rings = [Ring(0x0000_0000_4000_0000, 4), Ring(0x0000_0000_4001_0000, 4),
             Ring(0x0000_0001_2340_0000, 3), Ring(0xFFFF_FFF0_0000_0000, 4)]
    return Mon4Case("directed", 1102, table_of(plans), [M.Segment(0.6)], rings, ebn0=20.0, mem_random=10,
                    intent=[no_marginal, model_clean])


def case_rings():
    """Four rings: one filled by slow software, one hit by error responses, one
    shared by two carriers, one enabled late."""
    rng = np.random.default_rng(1201)
    bins = sparse_bins(rng, 8)
    numbers = (2, 9, 14, 22, 27, 31, 4, 17)
    ring_of = {2: 0, 9: 1, 14: 2, 22: 2, 27: 3, 31: 0, 4: 0, 17: 1}
    offsets = (140, 260, 420, 560, 700, 860, 980, 1120)
    plans = []
    for k, number in enumerate(numbers):
        slots = random_slots(rng, 2, delay=float(rng.uniform(-0.1, 0.1)), angle=float(rng.uniform(-50, 50)))
        plans.append((number, spec(number, bins[k], offsets[k], slots, ring=ring_of[number],
                                   frame_number=17 * number)))
    rings = [Ring(0x0000_0000_8000_0000, 1), Ring(0x0000_0000_8010_0000, 2),
             Ring(0x0000_0002_0000_0200, 3), Ring(0x0000_0000_8020_0000, 2, enabled=False)]
    events = [
        (0.17, "hold", 0),
        (0.55, "release", 0),
        (0.20, "error_body", 1),
        (0.48, "clear", 1),
        (0.52, "error_desc", 1),
        (0.68, "clear", 1),
        (0.47, "enable", 3),
    ]
    events.sort()
    case = Mon4Case("rings", 1202, table_of(plans), [M.Segment(0.7, events=events)], rings, ebn0=20.0,
                    mem_random=30)

    def ring_fills(k, res, counts, c):
        configs = [s.config if s else None for s in c.carriers]
        for ring, lo, hi in event_spans(c, k, ("hold",), "release"):
            got = len(records_on(res, ring, lo, hi - RECORD_LAG, configs))
            need = (1 << c.rings[ring].log2_slots) + 3
            if got < need:
                return False, f"ring {ring} held for {got} records, {need} needed to drop"
        for ring, lo, hi in event_spans(c, k, ("error_body", "error_desc"), "clear"):
            got = len(records_on(res, ring, lo, hi - RECORD_LAG, configs))
            if got < 2:
                return False, f"ring {ring} stopped over {got} records"
        first = M.samples_for(0.47)
        got = len(records_on(res, 3, 0, first - RECORD_LAG, configs))
        return got >= 1, f"{got} records on ring 3 before it is enabled"

    case.intent = [ring_fills]
    return case


def case_reset():
    rng = np.random.default_rng(1301)
    bins = sparse_bins(rng, 5)
    plans = []
    for k, number in enumerate((3, 8, 12, 21, 33)):
        slots = random_slots(rng, 2, delay=float(rng.uniform(-0.1, 0.1)), angle=float(rng.uniform(-50, 50)))
        plans.append((number, spec(number, bins[k], int(rng.integers(128, 700)), slots, ring=k % 4,
                                   frame_number=1000 + number)))
    rings = [Ring(0x0000_0000_9000_0000, 1), Ring(0x0000_0000_9010_0000, 3),
             Ring(0x0000_0000_9020_0000, 3), Ring(0x0000_0003_0000_0000, 3)]
    # Ring 0 is held through the soft reset, so it is full with drops counted when
    # the reset comes, and the count must reach the first descriptor after it.
    segments = [M.Segment(0.4, "rst"),
                M.Segment(0.4, "soft", events=[(0.12, "hold", 0)]),
                M.Segment(0.3, events=[(0.05, "release", 0)])]
    return Mon4Case("reset", 1302, table_of(plans), segments, rings, ebn0=20.0, mem_random=20)


def case_interferer():
    """Two-wave case: an equal-power co-channel interferer at -40 degrees on another TSC."""
    rng = np.random.default_rng(1401)
    bins = sparse_bins(rng, 5)
    plans = []
    inter = {"cir_db": 0.0, "angle": -40.0, "timing": 0.0}
    for k, number in enumerate((5, 16, 23, 29, 34)):
        slots = random_slots(rng, 1, delay=float(rng.uniform(-0.08, 0.08)), angle=0.0, interferer=inter)
        plans.append((number, spec(number, bins[k], (180, 330, 450, 560, 270)[k], slots, ring=k % 4,
                                   frame_number=40 * number)))
    rings = [Ring(0x0000_0000_A000_0000, 4), Ring(0x0000_0000_A001_0000, 4),
             Ring(0x0000_0000_A002_0000, 4), Ring(0x0000_0000_A003_0000, 4)]

    def decoded(k, res, counts, c):
        ok = counts["decoded"] >= 0.8 * max(counts["bursts"], 1)
        return ok, f"the model decodes {counts['decoded']} of {counts['bursts']} bursts with fewer than 5% errors"

    return Mon4Case("interferer", 1402, table_of(plans), [M.Segment(0.5)], rings, ebn0=9.0, zero_errors=False,
                    intent=[decoded])


# TWO-WAVE CASE
# Desired burst from 0 degrees and a burst of random symbols from -40 degrees on the
# same bin and time. A carrier at C/I -6 dB has its desired burst 4 dB below that of
# a carrier at 0 dB, so both carry the same total power.
TWO_WAVE_ANGLE = -40.0
TWO_WAVE_LOWER = {0.0: 0.0, -6.0: -4.0}

# The combiner target leaves about 26 dB of SINR on this case, where neither
# modulation makes an error in practice. 1,000 per million is the 8PSK bit-error
# rate at about 15 dB, so the limit leaves 10 dB for the estimation losses and
# still stops a combiner that passes the interferer (a fifth of the bits wrong).
TWO_WAVE_ERROR_PPM = 1000


def two_wave_slots(rng, frames, level, cir_db, spread=1.0):
    """Every (frame, slot) busy, the interferer of the same modulation, delays within
    +-spread symbols of the slot start."""
    slots = {}
    inter = {"cir_db": cir_db, "angle": TWO_WAVE_ANGLE, "timing": 0.0, "symbols": "random"}
    for f in range(frames):
        for s in range(P.SLOTS_PER_FRAME):
            mod = GMSK if rng.integers(2) == 0 else PSK8
            slots[(f, s)] = stimulus.SlotPlan(
                mod, int(rng.integers(P.NUM_TSC)), level + TWO_WAVE_LOWER[cir_db], "single", "static", angle=0.0,
                timing=float(rng.uniform(-spread, spread)), interferers=(dict(inter, modulation=mod),))
    return slots


def case_two_wave(name, seed, numbers, cirs, total_db, glob, frames=1.1):
    """The two-wave case on the given carriers at Es/N0 20 dB for the weakest desired
    burst. total_db is each carrier's power at the input, wanted and interferer."""
    rng = np.random.default_rng(seed)
    bins = sparse_bins(rng, len(numbers))
    level = total_db - 10.0 * np.log10(2.0)
    plans = []
    for k, number in enumerate(numbers):
        slots = two_wave_slots(rng, int(np.ceil(frames)) + 1, level, cirs[k])
        plans.append((number, spec(number, bins[k], 140 + 150 * k, slots, ring=k % 4, frame_number=90 * number)))
    rings = [Ring(0x0000_0000_6000_0000 + (r << 20), 4) for r in range(4)]
    weakest = level + min(TWO_WAVE_LOWER[c] for c in cirs)

    # The level that the case is for, measured where the AGC measures it
    def at_level(k, res, counts, c):
        powers = [job.result.record.power / 64.0 + job.desc.gain * P.GAIN_STEP_DB for job in res.jobs
                  if not job.result.record.no_burst]
        median = float(np.median(powers))
        if glob.agc_enable:
            target = -glob.agc_target_code * P.GAIN_STEP_DB
            ok = abs(median - target) <= 2.0
        else:
            ok = median >= -6.0
        return ok, f"median window power {median:.1f} dBFS on the 12-bit scale"

    case = Mon4Case(name, seed + 1, table_of(plans), [M.Segment(frames)], rings, ebn0=20.0, level=weakest,
                    glob=glob, error_ppm=TWO_WAVE_ERROR_PPM, intent=[at_level])
    return case


def case_two_wave_agc():
    """Interferer at C/I 0 and -6 dB with the AGC at its reset target. The carriers
    arrive at the target at gain 0, so the AGC holds them there. Three carriers at
    that level clip a few hundred of the 16-bit input samples."""
    return case_two_wave("two_wave_agc", 2201, (4, 11, 30), (0.0, -6.0, -6.0), -11.5, P.GlobalConfig())


def case_two_wave_fixed():
    """AGC off with a fixed gain of 13 dB, which puts the windows within 6 dB of full
    scale. The wanted burst at C/I 0 dB is 2,771 at the 16-bit input."""
    glob = P.GlobalConfig(agc_enable=False, agc_fixed_gain=26)
    total = 20.0 * np.log10(2771.0 / 32768.0) + 10.0 * np.log10(2.0)
    return case_two_wave("two_wave_fixed", 2301, (3, 8, 13, 18, 23, 28), (0.0, 0.0, -6.0, 0.0, 0.0, -6.0), total,
                         glob)


# DETECTION TARGET
# The sync unit's limit on ambiguity flags, 0.5 % of the bursts
AMBIGUOUS_PPM = 5000
DETECT_CARRIERS = 32
DETECT_FRAMES = 1.1
DETECT_LONG_FRAMES = 4.1


def case_detect(name, seed, tables=None, frames=DETECT_FRAMES):
    """The detection-target scene: single path from 0 degrees, Eb/N0 3 dB for both
    modulations, delay within +-8 symbols, every carrier at its own offset within
    +-1 kHz with the loops off, every slot busy."""
    rng = np.random.default_rng(seed)
    bins = sparse_bins(rng, DETECT_CARRIERS)
    plans = []
    for c in range(DETECT_CARRIERS):
        slots = {}
        for f in range(int(np.ceil(frames)) + 1):
            for s in range(P.SLOTS_PER_FRAME):
                mod = GMSK if rng.integers(2) == 0 else PSK8
                level = -30.0 + (10.0 * np.log10(3.0) if mod == PSK8 else 0.0)
                slots[(f, s)] = stimulus.SlotPlan(mod, int(rng.integers(P.NUM_TSC)), level, "single", "static",
                                                  angle=0.0, timing=float(rng.uniform(-8.0, 8.0)))
        plans.append((c, spec(c, bins[c], 128 + RATES_STAGGER * c, slots, ring=c % 4,
                              freq_hz=float(rng.uniform(-1000.0, 1000.0)), frame_number=3 * c, kp=0, ki=0)))
    rings = [Ring(0x0000_0000_5000_0000 + (r << 20), 5) for r in range(4)]

    def loops_still(k, res, counts, c):
        worst = max(abs(job.desc.grid_phase) for job in res.jobs)
        return worst < 0.5, f"grid phase moved by {worst:.1f}/256 sample"

    glob = P.GlobalConfig(timing_gain_shift=15)
    return Mon4Case(name, seed + 1, table_of(plans), [M.Segment(frames)], rings, ebn0=3.0, glob=glob,
                    zero_errors=False, tables=tables, ambiguous_ppm=AMBIGUOUS_PPM, intent=[loops_still])


def random_tables(seed):
    """Eight midambles drawn at random, with the pseudo-inverses that Tables computes."""
    rng = np.random.default_rng(seed)
    while True:
        midambles = 1 - 2 * rng.integers(0, 2, size=(P.NUM_TSC, P.MIDAMBLE_LEN))
        if len({tuple(m) for m in midambles}) == P.NUM_TSC:
            return Tables(midambles=midambles)


def placed_case(name, seed, slots_of, positions_of, frames):
    rng = np.random.default_rng(seed)
    plans = []
    for k, number in enumerate(LATE5_NUMBERS):
        slots = slots_of(rng, k, int(np.ceil(frames)) + 1)
        plans.append((number, spec(number, LATE5_BINS[k], LATE5_OFFSETS[k], slots, ring=k % 4,
                                   frame_number=90 * number)))
    carriers = table_of(plans)
    rings = [Ring(0x0000_0000_3000_0000 + (r << 20), 4) for r in range(4)]
    return Mon4Case(name, seed + 1, carriers, [M.Segment(frames)], rings, ebn0=30.0, level=LATE5_LEVEL,
                    glob=LATE5_GLOB, cadence=FULL_RATE, both_banks=True, burst_errors=LATE5_BURST_ERRORS,
                    detected_ppm=LATE5_DETECTED_PPM, intent=[positions_of(carriers, frames)])


def case_late5():
    """The MON1 late5 case on four antennas, the same channel on each, four rings."""
    return placed_case("late5", 2801, late5_slots, late5_positions, LATE5_FRAMES)


def case_urban6():
    """The MON1 urban6 case on four antennas, each path from its own direction."""
    return placed_case("urban6", 2901, urban6_slots, urban6_positions, URBAN6_FRAMES)


# Gaps in cycles: one antenna held in the middle of windows, then two antennas held
# until the first word after the gap closes a window.
MID_GAP = 5000
LONG_GAP = 20000


def case_stall():
    """Input stalls made by some of the antennas, with the windows that span them flagged."""
    rng = np.random.default_rng(1701)
    bins = sparse_bins(rng, 5)
    plans = []
    for k, number in enumerate((3, 11, 18, 26, 30)):
        slots = random_slots(rng, 1, delay=float(rng.uniform(-0.1, 0.1)), angle=float(rng.uniform(-50, 50)))
        plans.append((number, spec(number, bins[k], 160 + 140 * k, slots, ring=k % 4, frame_number=60 * number)))
    rings = [Ring(0x0000_0000_D000_0000, 4), Ring(0x0000_0000_D010_0000, 4),
             Ring(0x0000_0000_D020_0000, 4), Ring(0x0000_0000_D030_0000, 4)]
    frame = M.samples_for(1.0)

    def actions(k, res, fed):
        job = min(res.jobs, key=lambda j: abs(j.desc.open_sample - int(0.15 * frame)))
        middle = int(job.desc.newest[len(job.desc.newest) // 2]) * P.FRAME_ADVANCE
        closing = None
        for job in sorted(res.jobs, key=lambda j: abs(j.desc.close_sample - int(0.33 * frame))):
            newest = job.desc.newest
            if newest[-1] > newest[-2]:
                closing = int(newest[-1]) * P.FRAME_ADVANCE
                break
        return [(middle, "stall", MID_GAP, 0b0100), (closing, "stall", LONG_GAP, 0b1001)]

    def flagged(k, res, counts, c):
        spans = {j.carrier for j in res.jobs if j.desc.spans_stall}
        return len(spans) == 5, f"windows span a stall on carriers {sorted(spans)}"

    return Mon4Case("stall", 1702, table_of(plans), [M.Segment(0.45)], rings, ebn0=20.0, mem_random=10,
                    actions=actions, stall_checks=True, intent=[flagged])


def case_skew():
    """Every antenna's tvalid at random: first within the lead that keeps tready high, then
    beyond the FIFO bound."""
    rng = np.random.default_rng(1801)
    bins = sparse_bins(rng, 5)
    plans = []
    for k, number in enumerate((1, 10, 15, 24, 32)):
        slots = random_slots(rng, 1, delay=float(rng.uniform(-0.1, 0.1)), angle=float(rng.uniform(-50, 50)))
        plans.append((number, spec(number, bins[k], 150 + 130 * k, slots, ring=k % 4, frame_number=70 * number)))
    rings = [Ring(0x0000_0000_E000_0000, 4), Ring(0x0000_0000_E010_0000, 4),
             Ring(0x0000_0005_0000_0000, 4), Ring(0x0000_0000_E020_0000, 4)]

    def actions(k, res, fed):
        return [(0,) + BOUNDED, (M.samples_for(0.25),) + BEYOND]

    return Mon4Case("skew", 1802, table_of(plans), [M.Segment(0.5)], rings, ebn0=20.0, mem_random=10,
                    actions=actions, preload=PRELOAD)


def case_skew_reset():
    """rst_n with the antennas staggered beyond the bound, then a soft reset with the
    FIFOs holding different counts, then a drained segment."""
    rng = np.random.default_rng(1901)
    bins = sparse_bins(rng, 5)
    plans = []
    # The first three carriers' slot 0 windows close early enough to be required before
    # a cut, and the last two close their slot 1 windows within the last 3,000 samples,
    # so that a record is on its way to the DMA at each cut.
    offsets = (128, 150, 300, 450, 600)
    for k, number in enumerate((2, 8, 13, 20, 29)):
        slots = random_slots(rng, 2, delay=float(rng.uniform(-0.1, 0.1)), angle=float(rng.uniform(-50, 50)))
        plans.append((number, spec(number, bins[k], offsets[k], slots, ring=k % 4, frame_number=900 + number)))
    rings = [Ring(0x0000_0000_F000_0000, 3), Ring(0x0000_0000_F010_0000, 3),
             Ring(0x0000_0000_F020_0000, 3), Ring(0x0000_0006_0000_0000, 3)]
    modes = (BEYOND, BOUNDED, BEYOND)

    def actions(k, res, fed):
        return [(0,) + modes[k]]

    segments = [M.Segment(0.4, "rst"), M.Segment(0.4, "soft"), M.Segment(0.3)]
    return Mon4Case("skew_reset", 1902, table_of(plans), segments, rings, ebn0=20.0, mem_random=20,
                    actions=actions, preload=PRELOAD)


# The sixteenth window of a carrier at offset 256 closes near 2.06 frames, so 2.1
# frames cover two whole frames of slots, and 1.1 frames one.
def case_aligned(frames=2.1, whole_frames=2, name="aligned"):
    """All 35 carriers at one offset and every slot busy, over four rings with a busy memory."""
    rng = np.random.default_rng(1601)
    odd = [b for b in USABLE_BINS if b % 2 == 1]
    bins = [int(b) for b in rng.permutation(odd + [10, 22, 44])[: P.NUM_CARRIERS]]
    plans = []
    for c in range(P.NUM_CARRIERS):
        slots = random_slots(rng, int(np.ceil(frames)) + 1, timing=0.05, angle=float(rng.uniform(-50, 50)))
        plans.append((c, spec(c, bins[c], 256, slots, ring=c % 4, frame_number=50 * c)))
    rings = [Ring(0x0000_0000_C000_0000, 5), Ring(0x0000_0000_C010_0000, 5),
             Ring(0x0000_0004_0000_0000, 5), Ring(0x0000_0000_C020_0000, 5)]
    needed = whole_frames * P.SLOTS_PER_FRAME

    def every_slot(k, res, counts, c):
        seen = {}
        for job in res.jobs:
            if job.desc.close_sample + M.END_MARGIN <= M.samples_for(frames):
                seen.setdefault(job.carrier, []).append(job.slot.g)
        for number in range(P.NUM_CARRIERS):
            gs = seen.get(number, [])
            if len(gs) < needed or gs != list(range(gs[0], gs[0] + len(gs))):
                return False, f"carrier {number} has {len(gs)} required records, not {needed} in a row"
        return True, "every carrier has a record for every slot"

    # Ties on a ring leave by carrier number only if every carrier closes in the
    # same bank frame, so the grid phase must stay at 0.
    def loops_still(k, res, counts, c):
        worst = max(abs(job.desc.grid_phase) for job in res.jobs)
        return worst < 0.5, f"grid phase moved by {worst:.1f}/256 sample"

    glob = P.GlobalConfig(timing_gain_shift=15)
    return Mon4Case(name, 1602, table_of(plans), [M.Segment(frames)], rings, ebn0=20.0, glob=glob,
                    mem_random=30, zero_errors=False, intent=[every_slot, loops_still])


# Frames of the rates case. Staggered by 17 quarter symbols, the carriers of one
# ring close their windows at least 68 quarter symbols apart, across slots too.
RATES_FRAMES = 4.3
RATES_STAGGER = 17


def case_rates():
    """Timing, modulation and TSC at Eb/N0 3 dB, every slot of all 35 carriers."""
    rng = np.random.default_rng(1501)
    odd = [b for b in USABLE_BINS if b % 2 == 1]
    bins = [int(b) for b in rng.permutation(odd + [10, 22, 44])[: P.NUM_CARRIERS]]
    plans = []
    for c in range(P.NUM_CARRIERS):
        slots = {}
        for f in range(int(np.ceil(RATES_FRAMES)) + 1):
            for s in range(P.SLOTS_PER_FRAME):
                mod = GMSK if rng.integers(2) == 0 else PSK8
                level = -30.0 + (10.0 * np.log10(3.0) if mod == PSK8 else 0.0)
                slots[(f, s)] = stimulus.SlotPlan(mod, int(rng.integers(P.NUM_TSC)), level, "single", "static",
                                                  angle=float(rng.uniform(-50.0, 50.0)),
                                                  timing=float(rng.uniform(-8.0, 8.0)))
        # Both loop gains are 0, so every burst reaches the sync with its carrier's offset.
        plans.append((c, spec(c, bins[c], 128 + RATES_STAGGER * c, slots, ring=c % 4,
                              freq_hz=float(rng.uniform(-1000.0, 1000.0)), frame_number=c, kp=0, ki=0)))
    rings = [Ring(0x0000_0000_B000_0000 + (r << 20), 8) for r in range(4)]

    def every_slot(k, res, counts, c):
        seen = {}
        for job in res.jobs:
            seen.setdefault(job.carrier, []).append(job.slot.g)
        for number, gs in seen.items():
            if gs != list(range(gs[0], gs[0] + len(gs))):
                return False, f"carrier {number} misses a slot"
        return len(seen) == P.NUM_CARRIERS, f"{len(seen)} carriers have records"

    def loops_still(k, res, counts, c):
        worst = max(abs(job.desc.grid_phase) for job in res.jobs)
        return worst < 0.5, f"grid phase moved by {worst:.1f}/256 sample"

    glob = P.GlobalConfig(timing_gain_shift=15)
    return Mon4Case("rates", 1502, table_of(plans), [M.Segment(RATES_FRAMES)], rings, ebn0=3.0, glob=glob,
                    zero_errors=False, intent=[every_slot, loops_still])


# ENABLE, DISABLE AND WINDOW CHANGES
# The disable case's commits and checks are the MON1 case's (gen_top.disable_schedule).


def case_disable():
    """A disable, an enable and a commit of unchanged settings, all taken at the
    decision before frame 1, beside empty and saturated slots."""
    rng = np.random.default_rng(2001)
    bins = sparse_bins(rng, 5)
    offsets = DISABLE_OFFSETS
    plans = []
    for k, number in enumerate(DISABLE_NUMBERS):
        slots = random_slots(rng, 2, timing=0.04, delay=float(rng.uniform(-0.1, 0.1)),
                             angle=float(rng.uniform(-50, 50)))
        plans.append((number, spec(number, bins[k], offsets[k], slots, ring=k % 4, frame_number=700 * number + 11)))

    rings = [Ring(0x0000_0000_7000_0000, 4), Ring(0x0000_0000_7010_0000, 4),
             Ring(0x0000_0007_0000_0000, 4), Ring(0x0000_0000_7020_0000, 4)]
    glob = P.GlobalConfig(timing_gain_shift=15)
    commits, actions, intent = disable_schedule(plans, offsets, glob)

    return Mon4Case("disable", 2002, table_of(plans), [M.Segment(DISABLE_FRAMES)], rings, ebn0=20.0, glob=glob,
                    mem_random=10, actions=actions, commits=commits, intent=intent)


def case_window():
    """A WINDOW change under ENABLE low, written just after the decision before frame 0
    of a carrier that starts half a frame in."""
    rng = np.random.default_rng(2101)
    bins = sparse_bins(rng, 6)
    offsets = [150 + 130 * k for k in range(5)] + [1500]
    plans = []
    for k, number in enumerate((2, 9, 15, 20, 27, 32)):
        slots = random_slots(rng, 2, timing=0.04, delay=float(rng.uniform(-0.1, 0.1)),
                             angle=float(rng.uniform(-50, 50)))
        plans.append((number, spec(number, bins[k], offsets[k], slots, ring=k % 4, frame_number=600 * number + 5)))
    rings = [Ring(0x0000_0000_7800_0000, 4), Ring(0x0000_0000_7810_0000, 4),
             Ring(0x0000_0000_7820_0000, 4), Ring(0x0000_0008_0000_0000, 4)]
    glob = P.GlobalConfig(timing_gain_shift=15)
    new = dataclasses.replace(glob, win_pre=GEOMETRY_PRE)
    start = quiet_after_decision(offsets[::-1], 0, glob, new)
    window = GEOMETRY_PRE | glob.win_len << 8

    def actions(k, res, fed):
        return [(start, "geometry", window, glob.guard_point)]

    def moved(k, res, counts, c):
        after = [j for j in res.jobs if j.desc.open_sample > start + GEOMETRY_HOLD]
        before = [j for j in res.jobs if j.desc.open_sample < start]
        return len(after) >= 6 and len(before) >= 6, f"{len(before)} windows before the change, {len(after)} after"

    return Mon4Case("window", 2102, table_of(plans), [M.Segment(0.55)], rings, ebn0=20.0, glob=glob,
                    mem_random=10, actions=actions, geometry=M.Geometry(start, GEOMETRY_HOLD, new), intent=[moved])


CASES = {
    "directed": case_directed,
    "rings": case_rings,
    "reset": case_reset,
    "interferer": case_interferer,
    "aligned": case_aligned,
    "aligned_frame": lambda: case_aligned(1.1, 1, "aligned_frame"),
    "stall": case_stall,
    "skew": case_skew,
    "skew_reset": case_skew_reset,
    "rates": case_rates,
    "disable": case_disable,
    "window": case_window,
    "two_wave_agc": case_two_wave_agc,
    "two_wave_fixed": case_two_wave_fixed,
    "detect": lambda: case_detect("detect", 2401),
    "detect_random": lambda: case_detect("detect_random", 2501, random_tables(2511)),
    "detect_long": lambda: case_detect("detect_long", 2601, frames=DETECT_LONG_FRAMES),
    "detect_random_long": lambda: case_detect("detect_random_long", 2701, random_tables(2511), DETECT_LONG_FRAMES),
    "late5": case_late5,
    "urban6": case_urban6,
}


# CASE FILES
def record_bytes(job, noise):
    """The model's record as the block should write it, noise field as the testbench takes it."""
    rec = dataclasses.replace(job.result.record)
    if job.result.chan is not None:
        rec.noise = noise
    return rec.to_bytes()


def generate(case, outdir, with_records=False, with_windows=False):
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(case.seed)
    tables = case.tables or Tables()
    cfg = P.ReceiverConfig(antennas=ANTENNAS, combiner="rls", glob=case.glob, integer_back_end=True)
    codes = channelizer.prototype_codes(channelizer.design_prototype())

    M.write_tables(os.path.join(outdir, "tables0.txt"), tables)
    hexio.write_words(os.path.join(outdir, "proto.hex"), [hexio.twos(v, P.PROTO_BITS) for v in codes], P.PROTO_BITS)
    with open(os.path.join(outdir, "globals.txt"), "w") as f:
        for offset, value in M.global_writes(case.glob):
            f.write(f"{offset:04x} {value:08x}\n")
    configs = [s.config if s else None for s in case.carriers]
    with open(os.path.join(outdir, "carriers.txt"), "w") as f:
        for c, cc in enumerate(configs):
            if cc is None:
                continue
            assert cc.frame_offset >= 128, "frame offsets below 128 meet the first frame after a reset"
            fn = (cc.frame_number & 0x3FFFFF) | 1 << 31
            f.write(f"{c} {M.set_ctrl(cc):08x} {cc.nco_freq & 0xFFFFFFFF:08x} {M.set_frame(cc):08x} {fn:08x}\n")
    with open(os.path.join(outdir, "rings.txt"), "w") as f:
        for r, ring in enumerate(case.rings):
            assert ring.base % SLOT_BYTES == 0 and 1 <= ring.log2_slots <= 16
            ring_cfg = ring.log2_slots | int(ring.enabled) << 31
            f.write(f"{r} {ring.base & 0xFFFFFFFF:08x} {ring.base >> 32:08x} {ring_cfg:08x}\n")

    plan = [f"cadence {case.cadence[0]} {case.cadence[1]}",
            f"mem_random {case.mem_random}",
            f"zero_errors {int(case.zero_errors)}",
            f"drop_free {int(case.drop_free)}",
            f"record_lag {RECORD_LAG}",
            f"expect stall_checks {int(case.stall_checks)}",
            f"expect suppress {case.expect_suppress}",
            f"segments {len(case.segments)}"]
    if case.ambiguous_ppm >= 0:
        plan.append(f"expect ambiguous_ppm {case.ambiguous_ppm}")
    if case.error_ppm >= 0:
        plan.append(f"expect error_ppm {case.error_ppm}")
    plan += M.sent_checks(case)
    if case.preload:
        assert len(case.preload) == ANTENNAS and case.preload[0] == 0 and max(case.preload) <= 32
        plan.append("preload " + " ".join(str(n) for n in case.preload))
    summary = []
    cycles = 0.0
    plans = [s.plan if s else None for s in case.carriers]
    for k, seg in enumerate(case.segments):
        fed = M.samples_for(seg.frames)
        x, truths = stimulus.wideband_streams(plans, fed + M.TAIL_SAMPLES, rng, ANTENNAS,
                                              toplevel.frontend_latency(M.RESAMPLER_START),
                                              M.noise_dbfs(case), tables=tables)
        i_words, q_words, input_clips = stimulus.to_input_words(x)
        res = M.run_model(i_words + 1j * q_words, configs, cfg, tables, codes, True, case.commits, case.geometry)
        actions = case.actions(k, res, fed) if case.actions else []
        cycles += fed * max(case.cadence[0] / case.cadence[1], NOMINAL_CYCLES) * CYCLE_SLACK + SEGMENT_CYCLES
        cycles += sum(first for _, kind, first, _ in actions if kind == "stall")
        if M.stall_starts(actions) and M.MODEL_STALLS:
            res = M.run_model(i_words + 1j * q_words, configs, cfg, tables, codes, True, case.commits, case.geometry,
                              stalls=M.stall_starts(actions))
        with open(os.path.join(outdir, f"seg{k}_ant.hex"), "w") as f:
            for n in range(fed):
                f.write(" ".join(f"{hexio.pack_iq(i_words[a][n], q_words[a][n], P.IN_IQ_BITS):08x}"
                                 for a in range(ANTENNAS)) + "\n")

        truth_of = {(t.carrier, t.frame, t.slot): t for t in truths}
        margin = M.END_MARGIN if seg.end == "end" else M.CUT_MARGIN
        events = []
        for pos, kind, ring in seg.events:
            events.append(f"event {k} {M.samples_for(pos)} {kind} {ring}")
        differ = M.mark_stalls(res.jobs, actions)
        if differ:
            raise SystemExit(f"{case.name}: segment {k}: the model's stall flags differ from the interface "
                             f"document's rule on {differ}")
        for sample, kind, first, second in sorted(actions):
            events.append(f"action {k} {sample} {kind} {first} {second}")
        lines = []
        replay = []
        counts = dict(required=0, optional=0, no_burst=0, ambiguous=0, clipped=0, loose=0, model_errors=0, bits=0,
                      bursts=0, decoded=0)
        for job in res.jobs:
            close = job.desc.close_sample
            if close >= fed:
                continue
            required = close + margin <= fed
            truth = truth_of.get((job.carrier, job.slot.frame, job.slot.slot))
            rec_lines, compared = record_lines(job, required, truth, tables, cfg)
            lines += rec_lines
            if with_records:
                fields = [int(v) for v in rec_lines[0].split()[1:]]
                data = record_bytes(job, fields[FIELD_NOISE])
                replay.append(f"{close} {configs[job.carrier].ring} {len(data)} " + data.hex())
            rec = job.result.record
            counts["required" if required else "optional"] += 1
            counts["no_burst"] += int(rec.no_burst)
            counts["ambiguous"] += int(rec.ambiguous)
            counts["clipped"] += int(job.desc.window_clips > 0)
            counts["loose"] += int(rec_lines[0].split()[M.FIELD_LOOSE] != "0")
            if truth is not None and not truth.plan.empty:
                counts["bursts"] += 1
            if compared:
                em = truth_emitter(truth, rec)
                errors = int(np.sum(np.asarray(rec.hard_bits) != np.asarray(em.burst.bits)))
                counts["model_errors"] += errors
                counts["bits"] += len(rec.soft)
                counts["decoded"] += int(errors < 0.05 * len(rec.soft))
        _check_ring_order(case, k, res, configs)
        with open(os.path.join(outdir, f"seg{k}_expected.txt"), "w") as f:
            f.write("\n".join(lines) + ("\n" if lines else ""))
        if with_windows:
            M.write_windows(os.path.join(outdir, f"seg{k}_windows.pkl"), res.jobs, fed)
        if with_records:
            with open(os.path.join(outdir, f"seg{k}_records.txt"), "w") as f:
                f.write("\n".join(replay) + ("\n" if replay else ""))
        plan.append(f"segment {k} {fed} {seg.end} {counts['required'] + counts['optional']}")
        plan += events
        summary.append(f"segment {k}: {fed} samples, end {seg.end}, {counts['required']} required and "
                       f"{counts['optional']} optional records, {counts['no_burst']} no-burst, "
                       f"{counts['ambiguous']} ambiguous, {counts['clipped']} clipped, {counts['loose']} marginal, "
                       f"model {counts['model_errors']} bit errors in {counts['bits']}, "
                       f"{counts['decoded']} of {counts['bursts']} bursts decoded, "
                       f"{input_clips} clipped input samples")
        worst = M.check_phase_rule(res.jobs, case.glob)
        if worst > 4.0:
            raise SystemExit(f"{case.name}: segment {k}: grid phase rule off by {worst:.1f}/256 sample")
        for check in case.intent:
            ok, text = check(k, res, counts, case)
            if not ok:
                raise SystemExit(f"{case.name}: segment {k}: {text}")
    plan.append(f"cycle_limit {int(cycles)}")
    with open(os.path.join(outdir, "plan.txt"), "w") as f:
        f.write("\n".join(plan) + "\n")
    print(f"{case.name}: " + "; ".join(summary))


# The testbench takes the model's order on a ring to count the records dropped
# before each descriptor, so no two records of a ring may close near together.
# Records that close in the same bank frame on the same slot count leave by
# carrier number, which is also the model's order, so such ties are allowed.
ORDER_GAP = 256


def _check_ring_order(case, k, res, configs):
    closes = {}
    for job in res.jobs:
        closes.setdefault(configs[job.carrier].ring, []).append((job.desc.close_sample, job.close_sample))
    for ring, values in closes.items():
        values.sort()
        for (close, last), (next_close, next_last) in zip(values, values[1:]):
            if next_close == close and next_last == last:
                continue
            if next_close - close < ORDER_GAP:
                raise SystemExit(f"{case.name}: segment {k}: two records of ring {ring} close "
                                 f"{next_close - close} samples apart")


def main():
    args = [a for a in sys.argv[1:] if a not in ("--records", "--windows")]
    if len(args) != 2 or args[0] not in CASES:
        sys.exit(f"usage: gen_mon4.py {{{'|'.join(CASES)}}} OUTDIR [--records] [--windows]")
    generate(CASES[args[0]](), args[1], "--records" in sys.argv[1:], "--windows" in sys.argv[1:])


if __name__ == "__main__":
    main()
