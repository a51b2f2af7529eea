"""Whole receiver: antenna streams in, records out, with the loops closed."""

import math
from dataclasses import dataclass, field

import numpy as np

from . import params as P
from . import carrier, channelizer, framing, receiver, timing
from .tables import Tables


@dataclass
class TopJob:
    carrier: int
    close_sample: int
    result: receiver.BurstResult
    slot: framing.SlotTiming
    samples: np.ndarray
    desc: receiver.JobDesc


@dataclass
class TopResult:
    jobs: list  # in dispatch order
    records: list
    bank_frames: int
    latency: float  # seconds from input sample 0 to quarter symbol 0
    trace: dict = field(default_factory=dict)


def frontend_latency(start_position=-2.0):
    """Signal time of quarter symbol 0: bank group delay and the resampler's first position."""
    newest = P.FRAME_ADVANCE * start_position + P.FRAME_ADVANCE - 1
    return (newest - channelizer.GROUP_DELAY) / P.INPUT_RATE


class CarrierChain:
    """Front end of one carrier after the bank: AGC, NCO, resampler, frame model."""

    # Output sample 0 is made from the first bank frame at position 0 and stands
    # two frames earlier, so its early taps are the zeros of an empty history.
    START = -2.0  # resampler position of output sample 0, in bank frames

    def __init__(self, index, bins, ccfg, rcfg, tables, integer=False, committed=True):
        self.integer = integer  # bank words, AGC, NCO and resampler in the units' integers
        self.committed = committed  # the run starts with a commit, not with a soft reset alone
        self.index = index
        self.x = bins  # bank output of this carrier's bin, frames x antennas
        self.ccfg = ccfg
        self.rcfg = rcfg
        self.glob = rcfg.glob
        self.tables = tables
        frames, ants = bins.shape
        self.prepared = np.zeros((frames, ants), dtype=complex)
        self.clipped = np.zeros(frames, dtype=bool)  # per bank frame, at the gain in force
        self.m_prep = 0
        self.switches = []  # (first frame, gain code or None, NCO word or None)
        self.switch_frame = {}  # slot g -> first bank frame of its settings
        initial = self.glob.agc_fixed_gain
        self.gain_table = [initial] * P.SLOTS_PER_FRAME
        self.floop = carrier.FrequencyLoop(ccfg.nco_freq, ccfg.loop_kp_shift, ccfg.loop_ki_shift,
                                           ccfg.loop_acq_kp_shift, ccfg.loop_acq_count)
        self.nco = carrier.Nco(self.floop.word)
        self.tloop = timing.TimingLoop(self.glob.timing_gain_shift, self.glob.timing_ramp_max, self.glob.guard_point)
        self.current = (initial, self.floop.word)
        self.max_out = int(math.floor((frames - 3 - self.START) / timing.STEP)) - 2
        self.out = np.zeros((self.max_out, ants), dtype=complex)
        self.positions = np.zeros(self.max_out)
        self.word_clipped = np.zeros(self.max_out, dtype=bool)  # per output, OR over its four taps
        self.n = 0
        self.pending = {}  # strobe g -> (freq estimate, timing estimate)
        self.sequence = 0
        self.next_changed = committed  # settings-changed flag of the next captured window
        self.stall_frames = []  # bank frames that hold the first sample after each stall
        self.trace = {"nco": [], "timing": [], "gain": []}

    # FRAMES
    def ensure_frames(self, upto):
        upto = min(upto, self.x.shape[0])
        while self.m_prep < upto:
            gain, word = self._setting_at(self.m_prep)
            stop = upto
            for first, _, _ in self.switches:
                if self.m_prep < first < stop:
                    stop = first
            seg = self.x[self.m_prep : stop]
            if self.integer:
                re, im, clip = channelizer.integer_agc(seg.real.astype(np.int64), seg.imag.astype(np.int64), gain)
                scaled = re + 1j * im
            else:
                scaled, clip = channelizer.apply_gain(seg, gain)
            self.nco.word = word & carrier.MASK
            if self.integer:
                y_i, y_q = self.nco.derotate_integer(re, im)
                self.prepared[self.m_prep : stop] = y_i + 1j * y_q
            else:
                rot = self.nco.derotate(scaled)
                self.prepared[self.m_prep : stop] = np.floor(rot.real + 0.5) + 1j * np.floor(rot.imag + 0.5)
            self.clipped[self.m_prep : stop] = np.any(clip, axis=1)
            self.m_prep = stop

    # OUTPUTS
    def produce(self, upto):
        upto = min(upto, self.max_out)
        count = upto - self.n
        if count <= 0:
            return
        phase = self.tloop.advance(count)
        idx = np.arange(self.n, upto)
        pos = self.START + (idx + phase / float(P.TIME_FRAC)) * timing.STEP
        self.ensure_frames(int(np.floor(pos[-1])) + 3)
        if self.integer:
            units = int(round(self.START * timing.UNITS)) + idx * 768 + 3 * phase
            self.out[self.n : upto] = timing.interpolate_integer(self.prepared, units)
            base = units // timing.UNITS
        else:
            base = np.floor(pos).astype(int)
            y = timing.interpolate(self.prepared, pos)
            top = (1 << (P.IQ_BITS - 1)) - 1
            re = np.clip(np.floor(y.real + 0.5), -top - 1, top)
            im = np.clip(np.floor(y.imag + 0.5), -top - 1, top)
            self.out[self.n : upto] = re + 1j * im
        self.positions[self.n : upto] = pos
        self.word_clipped[self.n : upto] = self._taps_clipped(base)
        self.n = upto

    def _taps_clipped(self, base):
        taps = base[:, None] + np.arange(-1, 3)[None, :]
        flags = self.clipped[np.clip(taps, 0, self.clipped.size - 1)] & (taps >= 0)
        return np.any(flags, axis=1)

    def frame_at(self, sample):
        """Bank frame from which a change at this output sample takes effect."""
        pos = self.START + sample * timing.STEP + self.tloop.phase / float(P.TIME_FRAC) * timing.STEP
        return int(math.floor(pos)) - 1

    def frame_after(self, q):
        """Bank frame after the one whose output covers quarter symbol q. A unit
        applies a strobe from its next word, and the word k that makes an output
        stands between frames k - 2 and k - 1."""
        sample = framing.strobe_sample(q)
        # A window that closes before this strobe leaves the last strobe's ramp still to
        # run here, so the phase is taken at the strobe's own output.
        phase = self.tloop.phase_after(sample - self.n + 1) if sample >= self.n else self.tloop.phase
        pos = self.START + (sample + phase / float(P.TIME_FRAC)) * timing.STEP
        return int(math.floor(pos)) + 3

    # STROBES
    def strobe(self, g, slot_next):
        """Strobe that ends slot g: gain of slot g+1, loop estimates of burst g-1."""
        freq, tim = self.pending.pop(g, (None, None))
        if freq is not None:
            self.floop.update(freq)
        guard = slot_next.q_start - P.QSYM_PER_SLOT + self.glob.guard_point
        first = self.frame_after(guard - P.LEAD_CHAN_QSYM)
        self.switch_frame[slot_next.g] = first
        gain = self.gain_table[slot_next.slot]
        self.switches.append((first, gain, None))
        self.switches.append((self.frame_after(guard - P.LEAD_NCO_QSYM), None, self.floop.word))
        self.trace["nco"].append((g, self.floop.word))
        self.trace["gain"].append((g + 1, gain))
        return tim

    def newest_frame(self, sample):
        """Bank frame whose word makes this output sample."""
        return int(np.floor(self.positions[sample])) + 2

    # WINDOWS
    def capture(self, st):
        """Window of slot st. Its settings-changed flag is next_changed, set by run, and a
        window spans a stall when its first sample comes from a bank frame before the one
        that holds the first input sample after the stall, and a later sample from that frame
        or after."""
        samples = self.out[st.first_sample : st.first_sample + st.length].T.copy()
        lo = max(st.guard_open, 0)
        hi = min(st.guard_close, st.length)
        slot_part = samples[:, lo:hi]
        power12 = channelizer.power_dbfs(slot_part)
        # The frame fixed at the strobe, because a timing ramp since then can move
        # frame_at across a bank frame and misread the gain in force.
        f0 = self.switch_frame.get(st.g, self.frame_at(st.strobe_open))
        gain = self._gain_of(f0)

        # Clipped words are counted over the measured samples, as for the power.
        # The tail of the span comes after the next slot's channelizer strobe, so
        # its clips are made at that slot's gain and still count here.
        first = st.first_sample
        clips = int(np.count_nonzero(self.word_clipped[first + lo : first + hi]))
        first_pos = self.positions[st.first_sample]
        timestamp = P.FRAME_ADVANCE * (int(np.floor(first_pos)) + 2) + P.FRAME_ADVANCE - 1
        desc = receiver.JobDesc(
            carrier=self.index,
            frame=(st.frame + self.ccfg.frame_number) % (1 << 22),
            slot=st.slot,
            nominal=st.nominal,
            half_sample=st.half_sample,
            timestamp=timestamp,
            gain=gain,
            clip_count=min(clips, (1 << 9) - 1),
            power_db=power12 - gain * P.GAIN_STEP_DB,
            nco_freq=self._word_of(f0),
            ring=self.ccfg.ring,
            settings_changed=self.next_changed,
            stall=any(self.newest_frame(first) < m <= self.newest_frame(st.last_sample) for m in self.stall_frames),
            sequence=self.sequence,
            guard_open=st.guard_open,
            guard_close=st.guard_close,
        )
        self.sequence += 1
        self.gain_table[st.slot] = channelizer.next_gain(gain, power12, clips, self.glob)
        return samples, desc

    def _setting_at(self, frame):
        gain, word = self.current
        for first, g, w in self.switches:
            if first <= frame:
                gain = g if g is not None else gain
                word = w if w is not None else word
        return gain, word

    def _gain_of(self, frame):
        return self._setting_at(frame)[0]

    def _word_of(self, frame):
        return self._setting_at(frame)[1] & carrier.MASK


def run(streams, carriers, rcfg=None, tables=None, prototype=None, integer_bank=False, committed=True, stalls=()):
    """Run the receiver on antenna streams.

    streams: complex 16-bit samples, antennas x N (integers as I + jQ).
    carriers: list of CarrierConfig (index = carrier number); None or disabled skip.
    prototype: unit-gain taps, or 18-bit codes with integer_bank, which runs the
    bank, AGC, NCO and resampler in the units' integer arithmetic.
    committed: False for a run that starts at a soft reset with no commit after it,
    where the first records carry no settings-changed flag.
    stalls: input sample index of the first sample accepted after each input stall.

    The frame model of every carrier runs from sample 0 whether it is enabled or not, so
    a carrier's enable changes (CarrierConfig.enable_changes) only select the frames whose
    windows are captured. Its strobes, loops and gain table go on through disabled frames.
    """
    stall_frames = sorted({int(n) // P.FRAME_ADVANCE for n in stalls})
    rcfg = rcfg or P.ReceiverConfig()
    tables = tables or Tables()
    ants = rcfg.antennas
    x = np.asarray(streams)[:ants]
    if integer_bank:
        codes = channelizer.prototype_codes(channelizer.design_prototype()) if prototype is None else prototype
        re, im = channelizer.integer_bank(np.real(x).astype(np.int64), np.imag(x).astype(np.int64), codes)
        frames = re + 1j * im
    else:
        h = channelizer.design_prototype() if prototype is None else np.asarray(prototype, dtype=float)
        frames = channelizer.FilterBank(h, ants).run(x)

    jobs = []
    for c, ccfg in enumerate(carriers):
        if ccfg is None or not (ccfg.enable or any(e for _, e in ccfg.enable_changes)):
            continue
        last_frame = None  # frame of the last captured window
        chain = CarrierChain(c, frames[:, :, ccfg.bin % P.NUM_BINS], ccfg, rcfg, tables, integer_bank, committed)
        chain.stall_frames = stall_frames
        g = 0
        # The first slot whose window starts at or after output sample 0.
        while framing.slot_timing(g, ccfg.frame_offset, rcfg.glob).first_sample < 0:
            g += 1
        while True:
            st = framing.slot_timing(g, ccfg.frame_offset, rcfg.glob)
            nxt = framing.slot_timing(g + 1, ccfg.frame_offset, rcfg.glob)
            if st.last_sample >= chain.max_out:
                break

            # Strobe ending slot g. Its settings are fixed before the samples
            # around it are made, and the timing ramp restarts at the strobe.
            tim = chain.strobe(g, nxt)
            chain.produce(st.strobe_close)
            chain.tloop.strobe(tim)

            # Window of slot g closes after the strobe.
            chain.produce(st.last_sample + 1)
            if ccfg.slot_mask >> st.slot & 1 and ccfg.enabled_in(st.frame):
                if last_frame is None:
                    changed = committed or ccfg.commit_before(st.frame, -1)
                else:
                    changed = ccfg.commit_before(st.frame, last_frame)
                last_frame = st.frame
                chain.next_changed = changed
                samples, desc = chain.capture(st)
                res = receiver.process(samples, desc, tables, rcfg)
                # The frequency and the timing of a good burst go to the loops together.
                # No-burst, ambiguous and low-quality bursts send neither.
                if res.steers_loops and res.chan is not None:
                    chain.pending[g + 1] = (res.chan.freq_word, res.record.timing)
                res.record.loops_updated = res.steers_loops
                jobs.append(TopJob(c, st.last_sample, res, st, samples, desc))
            g += 1

    ordered = framing.dispatch_order(jobs)
    return TopResult(ordered, [j.result.record for j in ordered], frames.shape[0], frontend_latency(CarrierChain.START))
