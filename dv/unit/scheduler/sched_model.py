import copy
import math
from dataclasses import dataclass

FRAME = 5000
SLOT = 625
SLOTS = 8
HALF_FRAME = 2500
LEAD_CHAN = 24
LEAD_NCO = 16
LEAD_RESAMP = 4
WIN_MAX = 376
FRAME_MOD = 1 << 22
GAIN_MAX = 127
NUM_CARRIERS = 35
IQ_MAX = 2047

FREE, OPEN, BUSY = 0, 1, 2
CHAN, NCO, RESAMP = 0, 1, 2

# A disabled carrier without words for longer than this is idle; with words this recently it
# is not. Cases avoid commits in between, where the tick decides.
IDLE_AFTER = 4096 + 8
BUSY_WITHIN = 2048 - 8

# A stall is detected when no word has entered S1 for this many cycles. With the last word on
# the port in cycle L and none after it, the pulse leaves in cycle L + STALL_PULSE.
STALL_CYCLES = 2048
STALL_PULSE = STALL_CYCLES + 2

# Cycles from a word on the stream port to each effect
TAKE_LATENCY = 6
FRAME_NOW_LATENCY = 6
STROBE_LATENCY = 7
EVENT_LATENCY = 7
FRAME_SAMPLES = 32  # joined samples per bank frame
NCO_LATENCY = 6


def nco_now(c, cycle):
    """The NCO word in force that the testbench drives for carrier c in a cycle."""
    return (c * 0x9E3779B1 + cycle * 0x01000193) & 0xFFFFFFFF


def timestamp(frame):
    """Timestamp of a window whose sample 0 comes from a word of this bank frame: the
    newest joined sample of the frame."""
    return FRAME_SAMPLES * frame + FRAME_SAMPLES - 1


@dataclass
class GlobalCfg:
    enable: int = 0
    table_bank: int = 0
    taps0: int = 7
    taps1: int = 7
    agc_enable: int = 1
    agc_step: int = 12
    agc_target: int = 24
    agc_fixed_gain: int = 0
    win_pre: int = 20
    win_len: int = 188
    guard: int = 616


@dataclass
class Settings:
    enable: int = 0
    bin: int = 0
    ring: int = 0
    kp: int = 0
    ki: int = 0
    nco: int = 0
    offset: int = 0
    mask: int = 0
    fn: int = 0
    fload: int = 0


@dataclass
class Derived:
    pre4: int
    lead_chan: int
    lead_nco: int
    lead_resamp: int
    decision_lead: int
    geometry: tuple  # per half_sample: (length, nominal, guard_open, guard_close)


def derive(g):
    guard = min(max(g.guard, LEAD_CHAN), SLOT - 1)
    slack = SLOT - guard
    pre4 = 4 * g.win_pre
    lead_chan = slack + LEAD_CHAN
    length = 2 * min(g.win_len, WIN_MAX // 2)
    geometry = []
    for half in (0, 1):
        opening = pre4 - slack + half
        guard_open = 0 if opening < 0 else opening >> 1
        guard_open = min(guard_open, length)
        guard_close = min((pre4 + guard + half) >> 1, length)
        geometry.append((length, 2 * g.win_pre, guard_open, guard_close))
    return Derived(pre4, lead_chan, slack + LEAD_NCO, slack + LEAD_RESAMP,
                   max(pre4, lead_chan), tuple(geometry))


def covers(point, position):
    """A word at quarter symbol p holds quarter symbols p and p + 1."""
    d = (point - position) % FRAME
    return d in (0, 1), d


def word_slot(position):
    if position == FRAME - 1:
        return 0
    slot = 0
    for s in range(1, SLOTS):
        if position >= SLOT * s - 1:
            slot = s
    return slot


# LEVEL IN DB, AS THE SPECIFICATION DEFINES IT
DB_PER_OCTAVE = 197283  # 10*log10(2) in 2^-16 dB
DB_BASE = [round(65536 * 10 * math.log10(1 + k / 64)) for k in range(65)]


def level_db(x, in_frac=30, out_frac=6, width=32):
    """10*log10(x / 2^in_frac) in 1/2^out_frac dB from the leading one, a 64-entry table
    and linear interpolation on 16 bits; -32768 for zero."""
    if x == 0:
        return -32768
    lead = x.bit_length() - 1
    norm = (x << 22) << (width - 1 - lead)
    mant = (norm >> (width - 1)) & ((1 << 22) - 1)
    index = mant >> 16
    frac = mant & 0xFFFF
    base = DB_BASE[index]
    step = DB_BASE[index + 1] - DB_BASE[index]
    interp = (step * frac) >> 16
    shift = 16 - out_frac
    fine = (lead - in_frac) * DB_PER_OCTAVE + base + interp + (1 << (shift - 1))
    return fine >> shift


CODES_PER_DB_Q16 = 2041


def agc_step(power, clips, gain, g):
    err = -32 * g.agc_target - level_db(power)
    delta = (err * CODES_PER_DB_Q16 + (1 << 15)) >> 16
    step = g.agc_step
    if clips:
        delta = -step
    else:
        delta = max(-step, min(step, delta))
    return max(0, min(GAIN_MAX, gain + delta))


@dataclass
class Region:
    state: int = FREE
    index: int = 0
    window: dict = None


@dataclass
class Carrier:
    phase: int = 0
    decided: bool = False
    next_slot: int = 0
    frame_next: int = 0
    changed: bool = False
    frame_now: tuple = (0, 0)
    strobe_sync: bool = False
    strobe_next: list = None

    def __post_init__(self):
        self.strobe_next = [0, 0, 0]


def zone_slot(position, lead):
    """Slot whose zone the word lies in for a point of the given lead."""
    return word_slot((position + lead) % FRAME)


class SchedulerModel:
    def __init__(self, num_ant=4, start=0):
        self.num_ant = num_ant
        self.power_shift = 8 if num_ant == 1 else 6
        self.counts = dict(drop=0, suppress=0, clip=0, acquire=0, take=0, stall=0)
        self.stall_pulses = []  # cycles of sched_regs_stall
        self.stalled_spans = []  # [first, last] cycles of sched_regs_stalled, last None if open
        self.event_log = []  # (carrier, frame, slot, kind) of every window event
        self.hw_reset(start)
        self.jobs = []  # in close order

    # RESETS
    def hw_reset(self, start=0):
        self.g = GlobalCfg()
        self.shadow = [Settings() for _ in range(NUM_CARRIERS)]
        self.active = [Settings() for _ in range(NUM_CARRIERS)]
        self.pending = [False] * NUM_CARRIERS
        self.drain = 0
        self._clear_datapath()
        for c in self.carriers:
            c.frame_next = 0

    def clear(self, start=0):
        self._clear_datapath()
        for c, st in enumerate(self.carriers):
            st.frame_next = self.active[c].fn

    def _clear_datapath(self):
        self.carriers = [Carrier() for _ in range(NUM_CARRIERS)]
        self.regions = [[Region() for _ in range(NUM_CARRIERS)] for _ in range(2)]
        self.gain_table = [[0] * SLOTS for _ in range(NUM_CARRIERS)]
        self.last_word = [None] * NUM_CARRIERS
        self.last_any = None  # port cycle of the last word
        self.armed = False
        self.stalled = False
        self.after_stall = set()  # carriers whose next word is their first after a stall

    def _end_stalled(self, last):
        if self.stalled_spans and self.stalled_spans[-1][1] is None:
            self.stalled_spans[-1][1] = last

    def set_drain(self, on, cycle):
        """The drain is high from this cycle on, and no stall is detected while it is."""
        if on:
            self._detect(cycle - 1)
            self.armed = False
        self.drain = int(on)

    def finish(self, end):
        """Account for a stall pulse up to cycle end with no word after it, and end the stalled
        level at end, before a reset, a clear or the end of the case."""
        self._detect(end - 1)
        self._end_stalled(end)

    def _detect(self, cycle):
        """Detect a stall that begins before a word in this port cycle."""
        if self.armed and not self.stalled and self.last_any is not None \
                and cycle - self.last_any > STALL_CYCLES:
            pulse = self.last_any + STALL_PULSE
            self.stalled = True
            self.counts["stall"] += 1
            self.stall_pulses.append(pulse)
            self.stalled_spans.append([pulse, None])

    # REGISTER SIDE
    def commit(self, c, cycle):
        """Request a commit; returns True if it is taken at once (disabled, idle carrier)."""
        self.pending[c] = True
        if self.active[c].enable or not self._idle(c, cycle):
            return False
        shd = self.shadow[c]
        st = self.carriers[c]
        self.active[c] = copy.copy(shd)
        self.pending[c] = False
        st.decided = False
        st.next_slot = 0
        st.strobe_sync = False
        if shd.fload:
            st.frame_next = shd.fn
        st.changed = True
        self.counts["take"] += 1
        return True

    def _idle(self, c, cycle):
        last = self.last_word[c]
        if last is None or cycle - last > IDLE_AFTER:
            return True
        if cycle - last < BUSY_WITHIN:
            return False
        raise ValueError(f"carrier {c}: commit {cycle - last} cycles after its last word")

    def release(self, buffer, carrier):
        r = self.regions[buffer][carrier]
        assert r.state == BUSY
        r.state = FREE

    # ONE WORD
    def word(self, entry, cycle, c, data, clipped, timestamp):
        """Process word `entry` of carrier c; returns the events it causes."""
        g = self.g
        dv = derive(g)
        st = self.carriers[c]
        ev = dict(take=False, strobes=None, strobe_gain=None, drop=False, acquire=None,
                  closes=[])

        # Stall detection and the first word of each carrier after a stall
        self._detect(cycle)
        after_stall = False
        if self.stalled:
            after_stall = True
            self.stalled = False
            self._end_stalled(cycle + 1)
            self.after_stall = set(range(NUM_CARRIERS)) - {c}
        elif c in self.after_stall:
            after_stall = True
            self.after_stall.discard(c)
        self.last_any = cycle
        self.last_word[c] = cycle
        if not self.drain:
            self.armed = True
        ev["after_stall"] = after_stall

        phase = st.phase
        st.phase = (phase + 2) % FRAME
        act = self.active[c]
        shd = self.shadow[c]
        off_a = act.offset - FRAME if act.offset >= FRAME else act.offset
        off_s = shd.offset - FRAME if shd.offset >= FRAME else shd.offset
        pos_a = (phase - off_a) % FRAME
        pos_s = (phase - off_s) % FRAME
        delta = (off_a - off_s) % FRAME
        ahead = 0 < delta < HALF_FRAME
        decision_point = (FRAME - dv.decision_lead) % FRAME
        pend = self.pending[c]

        # Commit decision, at the first word in the decision zone once the carrier has decided
        # since its reset, and only on the word covering D before that
        base = pos_a
        in_zone = decision_point - 1 <= base <= FRAME - 2
        normal = (not st.decided) and (covers(decision_point, base)[0]
                                       or (st.strobe_sync and in_zone))
        early = pend and ahead and (not st.decided) and covers(decision_point, pos_s)[0]
        decide = normal or early
        take = early or (normal and pend and not ahead)
        old = act
        if take:
            position = pos_s
            settings = copy.copy(shd)
            frame_base = shd.fn if shd.fload else st.frame_next
            self.active[c] = copy.copy(shd)
            self.pending[c] = False
            self.counts["take"] += 1
            ev["take"] = True
        else:
            position = pos_a
            settings = act
            frame_base = st.frame_next
        wrap = position in (0, FRAME - 1)
        frame_now = frame_base if wrap else (frame_base - 1) % FRAME_MOD
        slot_after = 0 if decide else st.next_slot
        decided_after = st.decided or decide
        allowed = g.enable and not self.drain

        skipped = 0
        if decide and st.next_slot != 0 and allowed and old.enable:
            skipped = sum(1 for s in range(st.next_slot, SLOTS) if (old.mask >> s) & 1)

        # Window event at the first word in the opening zone of next_slot. It opens a window
        # only on the word that covers the opening point.
        hit, half = covers((SLOT * slot_after - dv.pre4) % FRAME, position)
        half = half if hit else 0
        event = zone_slot(position, dv.pre4) == slot_after and (slot_after != 0 or decided_after)
        opening = event and hit
        open_frame = frame_base if (slot_after == 0 and not wrap) else frame_now
        geometry = dv.geometry[half]
        due_now = allowed and settings.enable and ((settings.mask >> slot_after) & 1) \
            and geometry[0] != 0
        due = opening and due_now
        if event and not hit and due_now:
            skipped += 1
        if event:
            kind = ("open" if due else "not due") if hit else ("late" if due_now else "late, not due")
            self.event_log.append((c, open_frame, slot_after, kind))

        # Strobes: in slot order per kind once the carrier has decided. An early decision sends
        # the strobes still owed for the slot of the last window event and skips later ones.
        last_slot = (st.next_slot - 1) % SLOTS
        sync_after = st.strobe_sync or decide
        next_after = [0, 0, 0] if decide else list(st.strobe_next)
        strobes = [None, None, None]
        sent = [None, None, None]
        for kind, lead in ((CHAN, dv.lead_chan), (NCO, dv.lead_nco), (RESAMP, dv.lead_resamp)):
            for s in range(SLOTS):
                if sync_after:
                    hit_s = s == next_after[kind] and zone_slot(position, lead) == s
                else:
                    hit_s = covers((SLOT * s - lead) % FRAME, position)[0]
                if hit_s:
                    frame = frame_base if (s == 0 and not wrap) else frame_now
                    strobes[kind] = (s, frame)
                    sent[kind] = s
            if strobes[kind] is None and decide and st.strobe_sync \
                    and st.strobe_next[kind] == last_slot:
                strobes[kind] = (last_slot, (st.frame_next - 1) % FRAME_MOD)
        lookup = next((x[0] for x in strobes if x is not None), None)
        strobe_gain = None
        if lookup is not None:
            strobe_gain = self.gain_table[c][lookup] if g.agc_enable else g.agc_fixed_gain
        ev["strobes"] = strobes
        ev["strobe_gain"] = strobe_gain
        st.strobe_sync = sync_after
        st.strobe_next = [(sent[k] + 1) % SLOTS if sent[k] is not None else next_after[k]
                          for k in range(3)]

        # Carrier state
        st.decided = False if wrap else decided_after
        st.next_slot = (slot_after + 1) % SLOTS if event else slot_after
        st.frame_next = (frame_base + 1) % FRAME_MOD if wrap else frame_base
        st.frame_now = (frame_now, word_slot(position))

        # Regions, decided from their state before this word
        power = sum(i * i + q * q for i, q in data[: self.num_ant])
        suppress = skipped
        states = [self.regions[b][c].state for b in range(2)]
        captured = False
        for b in range(2):
            r = self.regions[b][c]
            if states[b] == OPEN:
                w = r.window
                index = r.index
                if after_stall:
                    w["stall"] = 1
                if w["guard_open"] <= index < w["guard_close"]:
                    w["acc"] += power
                    w["clips"] += clipped
                r.index += 1
                if index == w["length"] - 1:
                    r.state = BUSY
                    ev["closes"].append(b)
            if due and (slot_after & 1) == b:
                if states[b] == FREE:
                    captured = True
                    gain = self.gain_table[c][slot_after] if g.agc_enable else g.agc_fixed_gain
                    length, nominal, guard_open, guard_close = geometry
                    measure = guard_open <= 0 < guard_close
                    r.window = dict(
                        carrier=c, buffer=b, frame=open_frame, slot=slot_after, half=half,
                        length=length, nominal=nominal, guard_open=guard_open,
                        guard_close=guard_close, timestamp=timestamp,
                        nco=nco_now(c, cycle + NCO_LATENCY),
                        bank=g.table_bank, taps=g.taps1 if g.table_bank else g.taps0,
                        ring=settings.ring, changed=int(st.changed or take), gain=gain,
                        acc=power if measure else 0, clips=clipped if measure else 0,
                        first=entry, stall=0)
                    r.state = OPEN
                    r.index = 1
                    ev["acquire"] = g.table_bank
                    self.counts["acquire"] += 1
                elif states[b] == BUSY:
                    ev["drop"] = True
                    self.counts["drop"] += 1
                else:
                    suppress += 1
        # The channelizer strobe of a window's slot carries its gain, and the NCO word in force
        # is read at the resampler strobe.
        for kind in (CHAN, RESAMP):
            if strobes[kind] is None:
                continue
            s = strobes[kind][0]
            r = self.regions[s & 1][c]
            if r.window is not None and r.window["slot"] == s \
                    and (states[s & 1] == OPEN or (captured and slot_after == s)):
                if kind == CHAN:
                    r.window["gain"] = strobe_gain
                else:
                    r.window["nco"] = nco_now(c, cycle + NCO_LATENCY)
        st.changed = (st.changed or take) and not captured
        self.counts["suppress"] += suppress

        # Closed windows are finalized in close order, buffer A first.
        for b in ev["closes"]:
            self._finalize(self.regions[b][c].window)
        ev["frame_now"] = st.frame_now
        return ev

    def _finalize(self, w):
        count = w["guard_close"] - w["guard_open"]
        power = 0
        if count:
            power = (w["acc"] << self.power_shift) // count
            if power >= 1 << 32:
                power = 0
        w["power"] = power
        w["clip_count"] = w["clips"]
        if w["clips"]:
            self.counts["clip"] += 1
        self.gain_table[w["carrier"]][w["slot"]] = agc_step(power, w["clips"], w["gain"], self.g)
        self.jobs.append(w)
