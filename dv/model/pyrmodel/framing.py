"""Quarter-symbol frame model, capture windows, strobes and the job order."""

import math
from dataclasses import dataclass

from . import params as P


@dataclass
class SlotTiming:
    """Positions of one slot of one carrier on its resampled stream.

    Quarter symbol Q of the stream is output sample Q / 2. Slot g (counted from
    frame 0, slot 0 of the carrier) starts at Q = 625 g + frame_offset.
    """

    g: int
    frame: int
    slot: int
    q_start: int
    first_sample: int  # output sample of window sample 0
    half_sample: int
    length: int  # samples
    nominal: int  # window sample of the nominal burst start
    strobe_open: int  # output sample of the strobe that starts the slot
    strobe_close: int  # output sample of the strobe that ends the slot

    @property
    def last_sample(self):
        return self.first_sample + self.length - 1

    @property
    def guard_open(self):
        return self.strobe_open - self.first_sample

    @property
    def guard_close(self):
        return self.strobe_close - self.first_sample

    @property
    def region(self):
        return self.slot % 2  # 0: buffer A (even slots), 1: buffer B


def strobe_sample(q):
    """Output sample covering quarter symbol q, as the scheduler places its strobes."""
    return int(q) // 2


def slot_timing(g, frame_offset, glob):
    q_start = P.QSYM_PER_SLOT * g + frame_offset
    q_open = q_start - 4 * glob.win_pre
    first = q_open // 2
    return SlotTiming(
        g=g,
        frame=g // P.SLOTS_PER_FRAME,
        slot=g % P.SLOTS_PER_FRAME,
        q_start=q_start,
        first_sample=first,
        half_sample=q_open - 2 * first,
        length=2 * glob.win_len,
        nominal=2 * glob.win_pre,
        strobe_open=strobe_sample(q_start - P.QSYM_PER_SLOT + glob.guard_point),
        strobe_close=strobe_sample(q_start + glob.guard_point),
    )


def dispatch_order(jobs):
    """Jobs leave in order of window close, ties broken by carrier number."""
    return sorted(jobs, key=lambda j: (j.close_sample, j.carrier))


def region_drops(windows, release):
    """Windows not captured because their region was still busy.

    windows: (open_time, close_time, carrier, region, key) in one time unit;
    release: key -> time the job gave its region back. A region is busy from a
    window's close until its release; a window opening inside that span is dropped
    and its own region use never starts.
    """
    busy_until = {}
    dropped = []
    for open_t, close_t, carrier, region, key in sorted(windows):
        r = (carrier, region)
        if busy_until.get(r, -math.inf) > open_t:
            dropped.append(key)
            continue
        busy_until[r] = release.get(key, close_t)
    return dropped
