"""Model runs of the top-level tests and the files the MON1 testbench reads."""

import dataclasses
import inspect
import math
import os
import pickle
from dataclasses import dataclass, field

import numpy as np

from pyrmodel import chanest, channelizer, combiner, fixed, framing, hexio, receiver, stimulus, sync, timing, toplevel
from pyrmodel import params as P
from pyrmodel.tables import Tables

# The model sees this many samples past the end of the stream the block gets, so
# it knows every window that the block can close.
TAIL_SAMPLES = 4096

# A window whose last sample arrives this many input samples before the end of
# a drained segment must give a record. Three bank frames cover the resampler's
# look-ahead, the rest the pipeline.
END_MARGIN = 256

# Before a reset cut, a record is required only if its window closed this long
# before the end of the segment's stream (about 340,000 cycles at the nominal rate).
# The testbench cuts within the last 3,000 samples, so every required window closed
# more than a slot of back-end work for every carrier before the cut.
CUT_MARGIN = 12000

# Sync decisions whose runner-up comes this close are marginal, so the block may
# take either side without being wrong. A candidate LS window start is marginal
# when its residual comes within RESIDUAL_MARGIN of the least, and a lag when its
# energy comes within PEAK_MARGIN of the largest.
DETECT_MARGIN = 1.1
RESIDUAL_MARGIN = 1.05
PEAK_MARGIN = 1.05
SELECT_MARGIN = 1.05
MAX_ALTERNATIVES = 8
THRESHOLD_MARGIN = 1.1
QUALITY_MARGIN_DB = 1.5
CLIP_MARGIN = 3

# Loose-check bits of an expected record
LOOSE_DETECT = 1
LOOSE_NOBURST = 2
LOOSE_AMBIGUOUS = 4
LOOSE_QUALITY = 8
LOOSE_CLIP = 16
LOOSE_POWER = 32

# The window power travels as mean |x|^2 on the 12-bit scale with 8 fraction bits,
# so a slot below one code reads as power 0 (-32768 in the record).
POWER_FRACTION = 1 << 8

# Positions in an "R" line, counted with the leading "R"
FIELD_TSC = 8
FIELD_LOOSE = 23
FIELD_TRUTH = 24

FULL_SCALE_DB = 10.0 * math.log10(float(1 << (2 * (P.IQ_BITS - 1))))

CODE_SUM = 1 << 22

# MON4 takes the mean of the eight noise values before the logarithm, and the
# combiner document leaves the rounding of that mean open.
NOISE_MEAN_TOL = 1


# MODEL WITH WINDOW TRACES
RESAMPLER_START = toplevel.CarrierChain.START


class TracingChain(toplevel.CarrierChain):
    """Carrier chain that also notes where each window lies on the input stream."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.floop.tuning = self._tuning(0)

    def _tuning(self, frame):
        return (self.ccfg.bin, int(self.ccfg.enabled_in(frame)))

    # An enable change retunes the carrier at its boundary strobe, as a bin change does.
    # The loop starts again from the committed NCO word at the disable and again at the
    # enable, and the estimate that the strobe carries is applied after the restart.
    def strobe(self, g, slot_next):
        if slot_next.slot == 0:
            cc = self.ccfg
            self.floop.boundary(cc.nco_freq, cc.loop_kp_shift, cc.loop_ki_shift, cc.loop_acq_kp_shift,
                                cc.loop_acq_count, self._tuning(slot_next.frame))
        return super().strobe(g, slot_next)

    def capture(self, st, *args, **kwargs):
        samples, desc = super().capture(st, *args, **kwargs)
        pos = self.positions
        desc.close_sample = P.FRAME_ADVANCE * (int(math.floor(pos[st.last_sample])) + 2) + P.FRAME_ADVANCE - 1
        desc.open_sample = P.FRAME_ADVANCE * (int(math.floor(pos[st.first_sample])) + 2) + P.FRAME_ADVANCE - 1
        # Grid phase of the timing loop at the middle of the midamble, where sync
        # measures the burst.
        centre = st.first_sample + st.nominal + 2 * (self.tables.training_start + P.MIDAMBLE_LEN // 2)
        centre = min(centre, st.last_sample)
        desc.grid_phase = ((pos[centre] - self.START) / timing.STEP - centre) * P.TIME_FRAC
        desc.g = st.g

        # The word in force for the burst is the one at the midamble. The model
        # takes it at the opening strobe, where a timing ramp can leave it one
        # update behind the word that derotated the burst.
        desc.nco_freq = self._word_of(int(math.floor(pos[centre])) - 1)

        # Clipped samples at the window rate: a resampled sample is clipped when
        # any of its four bank frames is.
        lo = max(st.guard_open, 0)
        hi = min(st.guard_close, st.length)
        count = 0
        for k in range(lo, hi):
            base = int(math.floor(pos[st.first_sample + k]))
            if np.any(self.clipped[max(base - 1, 0) : base + 3]):
                count += 1
        desc.window_clips = count

        # Bank frame of the newest input of every window sample, for the stall flag
        desc.newest = np.floor(pos[st.first_sample : st.first_sample + st.length]).astype(int) + 2
        desc.spans_stall = False
        return samples, desc


# The reference model takes enable commits in CarrierConfig.enable_changes and input
# stalls in toplevel.run. A window change under ENABLE low is not in it, so
# run_with_changes below runs those cases.
MODEL_ENABLES = "enable_changes" in {f.name for f in dataclasses.fields(P.CarrierConfig)}
MODEL_STALLS = "stalls" in inspect.signature(toplevel.run).parameters


def run_model(words, carriers, cfg, tables, codes, committed=True, commits=None, geometry=None, stalls=()):
    if geometry is not None or (commits and not MODEL_ENABLES):
        return run_with_changes(words, carriers, cfg, tables, codes, committed, commits or {}, geometry)
    if commits:
        carriers = [dataclasses.replace(cc, enable_changes=tuple(commits[c])) if cc is not None and c in commits
                    else cc for c, cc in enumerate(carriers)]
    extra = dict(stalls=tuple(stalls)) if MODEL_STALLS else {}
    saved = toplevel.CarrierChain
    toplevel.CarrierChain = TracingChain
    try:
        return toplevel.run(words, carriers, cfg, tables, prototype=codes, integer_bank=True, committed=committed,
                            **extra)
    finally:
        toplevel.CarrierChain = saved


# CARRIER ENABLE AND WINDOW CHANGES
def opening_sample(first_sample):
    """Input sample whose bank frame makes output sample first_sample, with the grid
    phase at 0 (timing loop off)."""
    pos = RESAMPLER_START + first_sample * timing.STEP
    return P.FRAME_ADVANCE * (int(math.floor(pos)) + 2) + P.FRAME_ADVANCE - 1


@dataclass
class Geometry:
    sample: int  # input sample at which ENABLE goes low and WINDOW is written
    hold: int  # input samples with ENABLE low
    glob: P.GlobalConfig  # settings after the write


def run_with_changes(words, carriers, cfg, tables, codes, committed, commits, geometry):
    """toplevel.run with commits after the start and a WINDOW change under ENABLE low,
    as the interface document states them. commits maps a carrier to (frame, enable)
    pairs, each a commit taken at the decision before that frame (counted from the
    segment start). A disabled carrier's frame model runs on, so its windows after
    the enable sit where they would have been, its slot count and sequence go on, and
    the first window after every commit carries the settings-changed flag. A window
    keeps the geometry in force when it opens. The timing loop must be off, so that
    opening_sample() is exact."""
    assert cfg.glob.timing_gain_shift == 15, "window changes are placed with the timing loop off"
    x = np.asarray(words)[: cfg.antennas]
    re, im = channelizer.integer_bank(np.real(x).astype(np.int64), np.imag(x).astype(np.int64), codes)
    frames = re + 1j * im

    def timing_of(g, offset):
        st = framing.slot_timing(g, offset, cfg.glob)
        if geometry is not None and opening_sample(st.first_sample) >= geometry.sample:
            st = framing.slot_timing(g, offset, geometry.glob)
        return st

    jobs = []
    for c, ccfg in enumerate(carriers):
        if ccfg is None or not ccfg.enable:
            continue
        chain = TracingChain(c, frames[:, :, ccfg.bin % P.NUM_BINS], ccfg, cfg, tables, True, committed)
        plan = sorted(commits.get(c, []))
        enabled = True
        changed = False
        g = 0
        while framing.slot_timing(g, ccfg.frame_offset, cfg.glob).first_sample < 0:
            g += 1
        while True:
            st = timing_of(g, ccfg.frame_offset)
            nxt = timing_of(g + 1, ccfg.frame_offset)
            if st.last_sample >= chain.max_out:
                break
            tim = chain.strobe(g, nxt)
            chain.produce(st.strobe_close)
            chain.tloop.strobe(tim)
            chain.produce(st.last_sample + 1)

            # Decision before the frame, at its slot 0 window
            while plan and st.slot == 0 and plan[0][0] <= st.frame:
                enabled = bool(plan.pop(0)[1])
                changed = True
            due = enabled and ccfg.slot_mask >> st.slot & 1
            if geometry is not None:
                opening = opening_sample(st.first_sample)
                due = due and not geometry.sample <= opening < geometry.sample + geometry.hold
            if due:
                flag = changed or (committed and chain.sequence == 0)
                changed = False
                if MODEL_ENABLES:
                    chain.next_changed = flag
                    samples, desc = chain.capture(st)
                else:
                    samples, desc = chain.capture(st)
                    desc.settings_changed = flag
                res = receiver.process(samples, desc, tables, cfg)
                if res.steers_loops and res.chan is not None:
                    chain.pending[g + 1] = (res.chan.freq_word, res.record.timing)
                res.record.loops_updated = res.steers_loops
                jobs.append(toplevel.TopJob(c, st.last_sample, res, st, samples, desc))
            g += 1

    ordered = framing.dispatch_order(jobs)
    return toplevel.TopResult(ordered, [j.result.record for j in ordered], frames.shape[0],
                              toplevel.frontend_latency(RESAMPLER_START))


# CASE DESCRIPTION
@dataclass
class CarrierSpec:
    plan: stimulus.CarrierPlan
    config: P.CarrierConfig


@dataclass
class Segment:
    frames: float  # stream length in TDMA frames
    end: str = "end"  # "end": drain, "rst": rst_n cut, "soft": soft reset cut
    events: list = field(default_factory=list)  # (frame position, kind)


@dataclass
class Case:
    name: str
    seed: int
    carriers: list  # CarrierSpec per carrier number, or None
    segments: list
    ebn0: float = 25.0
    level: float = -30.0  # noise reference level, dB full scale of 16 bits
    glob: P.GlobalConfig = field(default_factory=P.GlobalConfig)
    tables: list = None  # table images, first loaded before the run
    tsc_map: list = None  # TSC of the second table for each TSC of the first
    cadence: tuple = (225, 8)
    sink_ready_low: int = 0  # percent
    zero_errors: bool = True  # a burst the model decodes perfectly must be perfect
    drop_free: bool = True
    rates: bool = False
    intent: list = field(default_factory=list)  # checks on the model run: f(segment, result, counts)
    # Register writes and input gaps placed from the model run: f(segment, result, fed)
    # gives (sample, kind, first, second) tuples for the testbench.
    actions: object = None
    expect_suppress: int = 0
    stall_checks: bool = False
    commits: dict = None  # carrier -> (frame, enable) commits after the start, see run_with_changes
    geometry: object = None  # Geometry
    both_banks: bool = False  # the first table image also goes into the idle bank 0
    burst_errors: int = -1  # most wrong hard bits in one burst detected as sent, -1 unchecked
    detected_ppm: int = -1  # least bursts detected as sent per million sent, -1 unchecked


def stall_spans(desc, sample):
    """True when the first word after an input gap before this sample is a window
    sample other than the first. That word is the first resampler output whose
    newest input lies in the bank frame holding the sample (interface document,
    input stalls)."""
    frame = sample // P.FRAME_ADVANCE
    return bool(desc.newest[0] < frame <= desc.newest[-1])


# A gap between two accepted samples of at least this many cycles is a stall
STALL_GAP = 2200


def stall_starts(actions):
    return [sample for sample, kind, first, _ in actions if kind == "stall" and first >= STALL_GAP]


def mark_stalls(jobs, actions):
    """Stall flags by the interface document's rule, set beside the model's own.
    Returns the windows on which the two differ."""
    starts = stall_starts(actions)
    differ = []
    for job in jobs:
        job.desc.spans_stall = any(stall_spans(job.desc, n) for n in starts)
        if MODEL_STALLS and bool(job.result.record.stall) != job.desc.spans_stall:
            differ.append((job.carrier, job.desc.frame, job.desc.slot))
    return differ


def samples_for(frames):
    return int(round(frames * P.QSYM_PER_FRAME / 4.0 * P.SYMBOL_TIME * P.INPUT_RATE))


def noise_dbfs(case):
    """Noise power over the whole input band for the case's Eb/N0 at its reference
    level (one bit a symbol): N0 = P / (Eb/N0 * symbol rate), spread over 12.8 MHz."""
    return case.level - case.ebn0 + 10.0 * math.log10(P.INPUT_RATE / float(P.SYMBOL_RATE))


# REGISTER VALUES
def set_ctrl(cc):
    return (int(cc.enable) | (cc.loop_acq_count & 0x7F) << 1 | (cc.bin & 0x3F) << 8 | (cc.ring & 3) << 16
            | (cc.loop_kp_shift & 15) << 20 | (cc.loop_ki_shift & 15) << 24 | (cc.loop_acq_kp_shift & 15) << 28)


def set_frame(cc):
    return (cc.frame_offset & 0x1FFF) | (cc.slot_mask & 0xFF) << 16


def global_writes(glob):
    """Global registers that differ from their reset values."""
    reset = P.GlobalConfig()
    out = []
    agc = (glob.agc_target_code & 0xFF) | (glob.agc_step & 15) << 8 | int(glob.agc_enable) << 12 \
        | (glob.agc_fixed_gain & 0x7F) << 16
    regs = [
        (0x040, agc, (reset.agc_target_code, reset.agc_step, reset.agc_enable, reset.agc_fixed_gain),
         (glob.agc_target_code, glob.agc_step, glob.agc_enable, glob.agc_fixed_gain)),
        (0x044, (glob.win_pre & 31) | (glob.win_len & 0xFF) << 8, (reset.win_pre, reset.win_len),
         (glob.win_pre, glob.win_len)),
        (0x048, glob.guard_point & 0x3FF, reset.guard_point, glob.guard_point),
        (0x04C, (glob.noburst_ratio & 0xFF) | (glob.ambiguity_ratio & 0xFF) << 8 | (glob.loop_quality & 0xFF) << 16,
         (reset.noburst_ratio, reset.ambiguity_ratio, reset.loop_quality),
         (glob.noburst_ratio, glob.ambiguity_ratio, glob.loop_quality)),
        (0x050, (glob.timing_gain_shift & 15) | (glob.timing_ramp_max & 0xFF) << 8,
         (reset.timing_gain_shift, reset.timing_ramp_max), (glob.timing_gain_shift, glob.timing_ramp_max)),
        (0x058, glob.soft_scale & 0xFF, reset.soft_scale, glob.soft_scale),
    ]
    for offset, value, old, new in regs:
        if old != new:
            out.append((offset, value))
    return out


# MARGINS
def loose_bits(res, cfg, window_clips):
    """Checks the block may fail on this record without being wrong."""
    s = res.sync
    bits = 0
    metric = s.excess_metric
    best = metric.max()
    m = 0 if s.modulation == stimulus.GMSK else 1
    other = metric.copy()
    other[m, s.tsc, :] = -1.0
    runner = other.max()
    if runner > 0.0 and best < DETECT_MARGIN * runner:
        bits |= LOOSE_DETECT
    limit = s.noburst_limit
    if (limit > 0.0 and limit / THRESHOLD_MARGIN < best < limit * THRESHOLD_MARGIN) or (best <= limit) != s.no_burst:
        bits |= LOOSE_NOBURST
    # The fit test rests on the residual noise, which a record not in step can move by 1.5 dB.
    fit = s.fit_limit
    if fit is not None and fit > 0.0 and fit / chanest.FIT_MARGIN < best < fit * chanest.FIT_MARGIN:
        bits |= LOOSE_NOBURST
    if best > 0.0:
        ratio = s.far_excess / best
        edge = cfg.glob.ambiguity_ratio / float(1 << fixed.sync_unit.AMBIGUITY_SHIFT)
        if edge / THRESHOLD_MARGIN < ratio < edge * THRESHOLD_MARGIN:
            bits |= LOOSE_AMBIGUOUS
    if res.chan is not None and abs(res.chan.snr_db - cfg.glob.loop_quality / 4.0) < QUALITY_MARGIN_DB:
        bits |= LOOSE_QUALITY
    if 0 < window_clips <= CLIP_MARGIN:
        bits |= LOOSE_CLIP
    if power_code(res) < 2.0:
        bits |= LOOSE_POWER
    return bits


def power_tolerance(res):
    """0.25 dB, plus what the block's roundings (about 1/2 LSB^2 a sample over the
    front end) add to a weak slot, in 1/64 dB."""
    mean = max(power_code(res) / POWER_FRACTION, 1e-3)
    return int(math.ceil((0.25 + 10.0 * math.log10(1.0 + 0.5 / mean)) * P.DB_FRAC))


def power_code(res):
    rec = res.record
    power12 = rec.power / float(P.DB_FRAC) + rec.gain * P.GAIN_STEP_DB
    return 10.0 ** ((power12 + FULL_SCALE_DB) / 10.0) * POWER_FRACTION


def refined_timing(energy, peak, half_sample, cfg):
    if cfg.integer_back_end:
        return fixed.fit_timing(energy, peak, half_sample)
    return sync.fit_timing(energy, peak, half_sample, cfg)


def db_code(value_db):
    return int(np.clip(np.round(value_db * P.DB_FRAC), -(1 << 15), (1 << 15) - 1))


def measurements(res, truth):
    """Fields that depend on the window start: timing, snr, cir, noise, evm,
    training errors, frequency estimate and the model's bit errors (-1 without truth).

    With one antenna the channel estimator gives C/(I+N), which equals the SNR.
    """
    rec = res.record
    cir = rec.snr
    errors = -1
    if truth is not None and not truth.plan.empty and len(rec.hard_bits) == len(truth.burst.bits):
        errors = int(np.sum(np.asarray(rec.hard_bits) != np.asarray(truth.burst.bits)))
    return [rec.timing, rec.snr, cir, rec.noise, rec.evm, min(rec.training_errors, 255), rec.freq_error, errors]


def peak_sync(job, sres, peak, tables, cfg):
    """The sync result that names peak as its largest lag: its timing and its
    candidate LS window starts, for the channel estimator to search."""
    m = 0 if sres.modulation == stimulus.GMSK else 1
    energy = sres.lag_energy[m, sres.tsc]
    span = 2 * tables.num_taps
    first, last = max(peak - span + 1, 0), min(peak, len(energy) - span)
    value, code = refined_timing(energy, peak, job.desc.half_sample, cfg)
    mid_start = sync.region_start(job.desc.nominal, tables, cfg) + first + 2 * (tables.num_taps - 1 - P.REF_OFFSET)
    if cfg.integer_back_end:
        mid_start &= fixed.BUFFER - 1
    return dataclasses.replace(sres, start=first, starts=last - first, peak_lag=peak, timing=value,
                               timing_code=code, mid_start=mid_start)


def forced(job, sres, tables, cfg, select=None):
    """receiver.process with the given sync result, and the selector when given."""
    saved_sync = sync.synchronize
    saved_select = combiner.select
    try:
        sync.synchronize = lambda window, tab, conf: sres
        if select is not None:
            combiner.select = select
        return receiver.process(job.samples, job.desc, tables, cfg)
    finally:
        sync.synchronize = saved_sync
        combiner.select = saved_select


def placements(job, tables, cfg):
    """Results the block may give for a job: the model's own first, then every other
    choice within the margins. Sync may take any lag within PEAK_MARGIN of the largest
    as its peak, and the channel estimator then any of that peak's candidate starts
    whose residual R(c) comes within RESIDUAL_MARGIN of the least. A start other than
    the search's own runs as a job with one candidate, which the estimator fits as it
    fits the start it chooses. Returns (timing code, result) pairs."""
    res = job.result
    s = res.sync
    m = 0 if s.modulation == stimulus.GMSK else 1
    energy = s.lag_energy[m, s.tsc]
    peaks = [s.peak_lag] + [int(lag) for lag in np.argsort(-energy, kind="stable")
                            if int(lag) != s.peak_lag and energy[lag] * PEAK_MARGIN >= energy[s.peak_lag]]
    out = [(s.timing_code, res)]
    for peak in peaks:
        if peak == s.peak_lag:
            searched = res
        else:
            searched = forced(job, peak_sync(job, s, peak, tables, cfg), tables, cfg)
            if searched.chan is None:
                continue
            out.append((searched.sync.timing_code, searched))
        chan = searched.chan
        if chan.residuals is None:
            continue
        least = chan.residuals[chan.choice]
        first = searched.sync.start - chan.choice
        order = np.argsort(chan.residuals, kind="stable")
        for c in (int(c) for c in order):
            if c == chan.choice or chan.residuals[c] > least * RESIDUAL_MARGIN:
                continue
            mid_start = searched.sync.mid_start + c - chan.choice
            if cfg.integer_back_end:
                mid_start &= fixed.BUFFER - 1
            one = dataclasses.replace(searched.sync, start=first + c, starts=0, mid_start=mid_start)
            result = forced(job, one, tables, cfg)
            if result.chan is not None:
                out.append((result.sync.timing_code, result))
            if len(out) >= MAX_ALTERNATIVES:
                return out
        if len(out) >= MAX_ALTERNATIVES:
            break
    return out


def merge_sets(sets, code, fields):
    """Add a measurement set, or widen the timing range of an equal one."""
    for entry in sets:
        if entry[2:] == fields:
            entry[0] = min(entry[0], code)
            entry[1] = max(entry[1], code)
            return
    sets.append([code, code] + fields)


def alternative_sets(job, truth, tables, cfg):
    """Measurement sets the block may give: each result of placements(), and with it
    the other T/2 phase when the two phases' tap energies are within SELECT_MARGIN.
    Each set is [timing low, timing high] and the fields of measurements() after its
    timing, and the model's own set comes first."""
    sets = []
    for code, result in placements(job, tables, cfg):
        merge_sets(sets, code, measurements(result, truth)[1:])
        taps = np.sum(np.abs(result.chan.h[:2]) ** 2, axis=1)
        if max(taps) <= SELECT_MARGIN * min(taps):
            flipped = forced(job, result.sync, tables, cfg, _flipped_select)
            # A placement that the channel estimator finds empty has no measurements; the
            # no-burst margin covers that side of the record.
            if flipped.chan is not None:
                merge_sets(sets, code, measurements(flipped, truth)[1:])
        if len(sets) >= MAX_ALTERNATIVES:
            break
    return sets[:MAX_ALTERNATIVES]


def _flipped_select(samples, sres, chan, tables, cfg):
    """The selector with the weaker T/2 phase."""
    energy = np.sum(np.abs(chan.h[:2]) ** 2, axis=1)
    stream = 1 - int(np.argmax(energy))
    z = combiner.derotate(samples, sres.modulation)
    x = combiner.symbol_streams(z[:1], sres.mid_start, tables, combiner.burst_symbols(tables))
    return combiner.CombResult(z=x[stream].copy(), c=chan.h[stream].copy(), sigma2=float(chan.noise[stream]),
                               stream=stream)


# RECORD LINES
def bit_string(bits):
    return "".join("1" if b else "0" for b in bits) if len(bits) else "-"


def record_lines(job, required, truth, tables, cfg):
    rec = job.result.record
    desc = job.desc
    res = job.result
    flags = rec.flags & ~(1 << 2 | 1 << 6)
    if desc.window_clips:
        flags |= 1 << 2
    if getattr(desc, "spans_stall", False):
        flags |= 1 << 6
    sets = [[rec.timing, rec.timing, rec.snr, rec.cir, 0, rec.evm, 0, rec.freq_error, -1]]
    if res.chan is not None:
        sets = alternative_sets(job, truth, tables, cfg)
    truth_fields = [0, 0, 0, 0]
    truth_bits = "-"
    if truth is not None and not truth.plan.empty:
        delay = stimulus.strongest_delay(truth.emitters[0].paths, 1) if truth.emitters else 0.0
        code = int(round(2.0 * (truth.plan.timing + delay) * P.TIME_FRAC))
        truth_fields = [1, int(truth.burst.modulation != stimulus.GMSK), truth.burst.tsc, code]
        truth_bits = bit_string(truth.burst.bits)
    head = [
        int(required), rec.carrier, rec.frame, rec.slot, desc.g, rec.length, rec.num_taps, rec.tsc,
        int(rec.modulation != stimulus.GMSK), rec.ring, flags, rec.gain, desc.window_clips, rec.sequence,
        rec.timestamp, rec.nco_freq & 0xFFFFFFFF, int(round(desc.grid_phase)), rec.timing, rec.power,
        power_tolerance(res), len(rec.soft),
        desc.close_sample, loose_bits(res, cfg, desc.window_clips),
    ] + truth_fields + [len(sets)]
    for fields in sets:
        head += fields
    soft = " ".join(str(int(v)) for v in rec.soft) if len(rec.soft) else "-"
    hard = bit_string(rec.hard_bits) if len(rec.soft) else "-"
    lines = ["R " + " ".join(str(int(v)) for v in head), soft, hard, truth_bits]
    if cfg.integer_back_end:
        lines.append(exact_line(res, cfg))
    return lines


def exact_line(res, cfg):
    """Bounds of the fields that the integer back end gives exactly or within the
    CORDIC's bound: frequency (NCO words), C/I and noise (1/64 dB)."""
    # The frequency is compared exactly in both builds, because the model's CORDIC
    # follows the estimator's bit by bit.
    freq_tol = cir_tol = 0
    if res.chan is not None:
        cir_tol = int(math.ceil(res.chan.cir_tol))
    noise_tol = NOISE_MEAN_TOL if cfg.mon4 else 0
    return f"E 1 {freq_tol} {cir_tol} {noise_tol}"


def check_phase_rule(jobs, glob):
    """The testbench rebuilds the grid phase from the reported timings, so the rule
    it uses must give the model's own phase."""
    rule = timing.TimingLoop(glob.timing_gain_shift, glob.timing_ramp_max, glob.guard_point)
    updates = {}
    worst = 0.0
    for job in sorted(jobs, key=lambda j: (j.carrier, j.desc.g)):
        rec = job.result.record
        done = updates.setdefault(job.carrier, [])
        phase = sum(v for g, v in done if g <= job.desc.g - 2)
        worst = max(worst, abs(phase - job.desc.grid_phase))
        if rec.loops_updated:
            done.append((job.desc.g, rule.reach(rec.timing)))
    return worst


# CASE FILES
def write_windows(path, jobs, fed):
    """The model's window samples and sync and channel results of every job, for
    comparing the block's loaded bursts with the model's on the same input."""
    out = []
    for job in jobs:
        if job.desc.close_sample >= fed:
            continue
        res = job.result
        entry = dict(carrier=job.carrier, frame=job.desc.frame, slot=job.desc.slot, samples=job.samples,
                     nominal=job.desc.nominal, half_sample=job.desc.half_sample, gain=job.desc.gain,
                     nco_freq=job.desc.nco_freq, no_burst=res.sync.no_burst, tsc=res.sync.tsc,
                     modulation=int(res.sync.modulation != stimulus.GMSK), mid_start=res.sync.mid_start,
                     timing=res.record.timing, start=res.sync.start, guard_open=job.desc.guard_open,
                     guard_close=job.desc.guard_close)
        if res.chan is not None:
            entry.update(h=res.chan.h, snr_db=res.chan.snr_db, freq_word=res.chan.freq_word, z=res.comb.z,
                         c=res.comb.c, sigma2=res.comb.sigma2, stream=res.comb.stream)
        out.append(entry)
    with open(path, "wb") as f:
        pickle.dump(out, f)


def write_tables(path, tables):
    with open(path, "w") as f:
        for offset, value in tables.register_image():
            f.write(f"{offset:04x} {value & 0xFFFFFFFF:08x}\n")


def remap_tsc(lines, mapping):
    fields = lines[0].split()
    fields[FIELD_TSC] = str(mapping[int(fields[FIELD_TSC])])
    if fields[FIELD_TRUTH] == "1":
        fields[FIELD_TRUTH + 2] = str(mapping[int(fields[FIELD_TRUTH + 2])])
    return [" ".join(fields)] + lines[1:]


def quiet_point(opens, sample, reach=7400):
    """Middle of the widest gap between window openings within a slot of the sample."""
    best = None
    for a, b in zip(opens, opens[1:]):
        middle = (a + b) // 2
        if abs(middle - sample) > reach:
            continue
        if best is None or b - a > best[0]:
            best = (b - a, middle)
    return sample if best is None else best[1]


def generate(case, outdir, with_windows=False):
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(case.seed)
    tables = case.tables or [Tables()]
    cfg = P.ReceiverConfig(antennas=1, combiner="select", glob=case.glob, integer_back_end=True)
    codes = channelizer.prototype_codes(channelizer.design_prototype())

    for k, tab in enumerate(tables):
        write_tables(os.path.join(outdir, f"tables{k}.txt"), tab)
    hexio.write_words(os.path.join(outdir, "proto.hex"), [hexio.twos(v, P.PROTO_BITS) for v in codes], P.PROTO_BITS)
    with open(os.path.join(outdir, "globals.txt"), "w") as f:
        for offset, value in global_writes(case.glob):
            f.write(f"{offset:04x} {value:08x}\n")
    configs = [spec.config if spec else None for spec in case.carriers]
    with open(os.path.join(outdir, "carriers.txt"), "w") as f:
        for c, cc in enumerate(configs):
            if cc is None:
                continue
            assert cc.frame_offset >= 128, "frame offsets below 128 meet the first frame after a reset"
            fn = (cc.frame_number & 0x3FFFFF) | 1 << 31
            f.write(f"{c} {set_ctrl(cc):08x} {cc.nco_freq & 0xFFFFFFFF:08x} {set_frame(cc):08x} {fn:08x}\n")

    plan = [f"cadence {case.cadence[0]} {case.cadence[1]}",
            f"sink_ready_low {case.sink_ready_low}",
            f"zero_errors {int(case.zero_errors)}",
            f"drop_free {int(case.drop_free)}",
            f"rates {int(case.rates)}",
            f"tables {len(tables)}",
            f"expect suppress {case.expect_suppress}",
            f"expect stall_checks {int(case.stall_checks)}",
            f"segments {len(case.segments)}"]
    plan += sent_checks(case)
    summary = []
    plans = [spec.plan if spec else None for spec in case.carriers]
    for k, seg in enumerate(case.segments):
        fed = samples_for(seg.frames)
        x, truths = stimulus.wideband_streams(plans, fed + TAIL_SAMPLES, rng, 1,
                                              toplevel.frontend_latency(RESAMPLER_START),
                                              noise_dbfs(case), tables=tables[0])
        i_words, q_words, input_clips = stimulus.to_input_words(x)
        # The MON1 testbench commits again after the soft reset that starts a case but
        # not after one that cuts a segment.
        committed = k == 0 or case.segments[k - 1].end != "soft"
        res = run_model(i_words + 1j * q_words, configs, cfg, tables[0], codes, committed, case.commits,
                        case.geometry)
        actions = case.actions(k, res, fed) if case.actions else []
        if stall_starts(actions) and MODEL_STALLS:
            res = run_model(i_words + 1j * q_words, configs, cfg, tables[0], codes, committed, case.commits,
                            case.geometry, stall_starts(actions))
        with open(os.path.join(outdir, f"seg{k}_ant0.hex"), "w") as f:
            for i, q in zip(i_words[0][:fed], q_words[0][:fed]):
                f.write(f"{hexio.pack_iq(i, q, P.IN_IQ_BITS):08x}\n")

        truth_of = {(t.carrier, t.frame, t.slot): t for t in truths}
        margin = END_MARGIN if seg.end == "end" else CUT_MARGIN
        switch = None
        events = []
        opens = sorted(job.desc.open_sample for job in res.jobs)
        for pos, kind in seg.events:
            sample = quiet_point(opens, samples_for(pos))
            events.append(f"event {k} {sample} {kind}")
            if kind == "bank":
                switch = sample
        differ = mark_stalls(res.jobs, actions)
        if differ:
            raise SystemExit(f"{case.name}: segment {k}: the model's stall flags differ from the interface "
                             f"document's rule on {differ}")
        for sample, kind, first, second in sorted(actions):
            events.append(f"action {k} {sample} {kind} {first} {second}")
        lines = []
        counts = dict(required=0, optional=0, no_burst=0, ambiguous=0, clipped=0, loose=0, model_errors=0, bits=0,
                      stalled=0)
        for job in res.jobs:
            close = job.desc.close_sample
            if close >= fed:
                continue
            required = close + margin <= fed
            truth = truth_of.get((job.carrier, job.slot.frame, job.slot.slot))
            rec_lines = record_lines(job, required, truth, tables[0], cfg)
            if switch is not None and job.desc.open_sample > switch:
                rec_lines = remap_tsc(rec_lines, case.tsc_map)
            lines += rec_lines
            rec = job.result.record
            counts["required" if required else "optional"] += 1
            counts["no_burst"] += int(rec.no_burst)
            counts["ambiguous"] += int(rec.ambiguous)
            counts["clipped"] += int(job.desc.window_clips > 0)
            counts["loose"] += int(rec_lines[0].split()[FIELD_LOOSE] != "0")
            counts["stalled"] += int(job.desc.spans_stall)
            if truth is not None and not truth.plan.empty and len(rec.soft) == len(truth.burst.bits):
                counts["model_errors"] += int(np.sum(np.asarray(rec.hard_bits) != np.asarray(truth.burst.bits)))
                counts["bits"] += len(rec.soft)
        with open(os.path.join(outdir, f"seg{k}_expected.txt"), "w") as f:
            f.write("\n".join(lines) + ("\n" if lines else ""))
        if with_windows:
            write_windows(os.path.join(outdir, f"seg{k}_windows.pkl"), res.jobs, fed)
        plan.append(f"segment {k} {fed} {seg.end} {counts['required'] + counts['optional']}")
        plan += events
        summary.append(f"segment {k}: {fed} samples, end {seg.end}, {counts['required']} required and "
                       f"{counts['optional']} optional records, {counts['no_burst']} no-burst, "
                       f"{counts['ambiguous']} ambiguous, {counts['clipped']} clipped, {counts['loose']} marginal, "
                       f"model {counts['model_errors']} bit errors in {counts['bits']}, "
                       f"{counts['stalled']} spanning a stall, {input_clips} clipped input samples")
        worst = check_phase_rule(res.jobs, case.glob)
        if worst > 4.0:
            raise SystemExit(f"{case.name}: segment {k}: grid phase rule off by {worst:.1f}/256 sample")
        _check_intent(case, k, res, counts)
    with open(os.path.join(outdir, "plan.txt"), "w") as f:
        f.write("\n".join(plan) + "\n")
    print(f"{case.name}: " + "; ".join(summary))


def sent_checks(case):
    """Plan lines of the checks against the sent bursts, shared with the MON4 generator."""
    lines = []
    if case.both_banks:
        lines.append("both_banks 1")
    if case.burst_errors >= 0:
        lines.append(f"expect burst_errors {case.burst_errors}")
    if case.detected_ppm >= 0:
        lines.append(f"expect detected_ppm {case.detected_ppm}")
    return lines


def _check_intent(case, k, res, counts):
    """A case that no longer exercises what it is for fails at generation."""
    for check in case.intent:
        ok, text = check(k, res, counts)
        if not ok:
            raise SystemExit(f"{case.name}: segment {k}: {text}")
