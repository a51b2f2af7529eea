"""Rates, sizes, register defaults and the settings the model runs with."""

from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

# RATES
SYMBOL_RATE = Fraction(1625000, 6)  # 270833.33 symbols/s
SYMBOL_TIME = 1.0 / float(SYMBOL_RATE)
INPUT_RATE = 12_800_000
NUM_BINS = 64
BIN_SPACING = INPUT_RATE / NUM_BINS  # 200 kHz
FRAME_ADVANCE = 32  # new input samples per filter bank frame
BANK_RATE = INPUT_RATE / FRAME_ADVANCE  # 400 kS/s per bin
SPS = 2
RESAMPLE_UP = 65
RESAMPLE_DOWN = 48  # output rate is 65/48 of the bank rate
assert Fraction(BANK_RATE) * Fraction(RESAMPLE_UP, RESAMPLE_DOWN) == SPS * SYMBOL_RATE

# TDMA
QSYM_PER_SLOT = 625
# Strobe leads of the channelizer and the NCO ahead of the guard point
LEAD_CHAN_QSYM = 24
LEAD_NCO_QSYM = 16
SLOTS_PER_FRAME = 8
QSYM_PER_FRAME = QSYM_PER_SLOT * SLOTS_PER_FRAME
SLOT_SYMBOLS = QSYM_PER_SLOT / 4  # 156.25

# SIZES
MAX_ANT = 4
NUM_CARRIERS = 35
NUM_TSC = 8
MIDAMBLE_LEN = 26
MAX_TAPS = 7
BURST_SYMBOLS = 148
PROTO_TAPS = 768
PROTO_BITS = 18
IQ_BITS = 12
IN_IQ_BITS = 16
SOFT_BITS = 6
PINV_FRAC = 15
TIME_FRAC = 256  # timing field, 1/256 sample
DB_FRAC = 64  # dB fields, 1/64 dB
NCO_BITS = 32
GAIN_STEP_DB = 0.5
GAIN_MAX_CODE = 127
WIN_MAX_SAMPLES = 376
ZPAD = 16  # symbol-spaced burst buffer starts at burst symbol -ZPAD

# SYNC SEARCH
SEARCH_SYMBOLS = 8  # nominal +-8 symbols
REF_LEN = 26  # reference symbols used by the correlator (the whole midamble)
REF_OFFSET = 0  # first reference symbol inside the midamble

# PREFILTER
FF_TAPS = 16


def hz_to_nco(freq_hz):
    """Frequency in Hz to a signed NCO word (2^32 per bank sample)."""
    return int(np.round(freq_hz / BANK_RATE * 2.0**NCO_BITS))


def nco_to_hz(word):
    """Signed NCO word to Hz."""
    word = int(word)
    if word >= 2**31:
        word -= 2**32
    return word * BANK_RATE / 2.0**NCO_BITS


def bin_frequency(bin_index):
    """Centre frequency of a bank bin; bins above 32 are negative."""
    b = int(bin_index) % NUM_BINS
    return (b - NUM_BINS if b > NUM_BINS // 2 else b) * BIN_SPACING


# GLOBAL SETTINGS
@dataclass
class GlobalConfig:
    """Global register fields, at their reset values."""

    agc_target_code: int = 24  # 0.5 dB below full scale
    agc_step: int = 12  # gain codes per frame at most
    agc_enable: bool = True
    agc_fixed_gain: int = 0
    win_pre: int = 20  # symbols before the nominal slot start
    win_len: int = 188  # symbols
    guard_point: int = 616  # quarter symbol of the slot
    noburst_ratio: int = 11
    ambiguity_ratio: int = 112  # far excess against the best window, in 1/512
    loop_quality: int = 24  # minimum SNR, 0.25 dB
    timing_gain_shift: int = 2
    timing_ramp_max: int = 4  # 1/256 sample per output sample
    forget_lambda: int = 0xFD71  # Q0.16, 0 means 1.0
    soft_scale: int = 16

    @property
    def lam(self):
        return 1.0 if self.forget_lambda == 0 else self.forget_lambda / 65536.0


# PER-CARRIER SETTINGS
@dataclass
class CarrierConfig:
    """Active set of one carrier."""

    enable: bool = True
    bin: int = 0
    ring: int = 0
    loop_kp_shift: int = 1
    loop_ki_shift: int = 4
    loop_acq_kp_shift: int = 0  # proportional gain while acquiring, integrator held
    loop_acq_count: int = 0  # estimates of the acquisition gear
    nco_freq: int = 0
    frame_offset: int = 0  # quarter symbols
    slot_mask: int = 0xFF
    frame_number: int = 0
    # Enable commits after the start, as (frame, enable): the value holds from slot 0 of that
    # frame, counted from the first frame of the run, on. Each is a commit, so the first record
    # after it carries the settings-changed flag.
    enable_changes: tuple = ()

    def enabled_in(self, frame):
        value = self.enable
        for first, enable in sorted(self.enable_changes):
            if first <= frame:
                value = enable
        return value

    def commit_before(self, frame, since):
        """A commit was taken at a frame in (since, frame]."""
        return any(since < first <= frame for first, _ in self.enable_changes)


@dataclass
class ReceiverConfig:
    """Everything the back end needs besides the tables."""

    antennas: int = 4
    combiner: str = "rls"  # "rls" (MON4) or "select" (MON1)
    glob: GlobalConfig = field(default_factory=GlobalConfig)
    # Reference channel of the combiner: "power" (two power iterations toward the
    # dominant whitened direction), "whitened" (strongest whitened stream),
    # "raw" (strongest raw stream) or "eigen" (dominant whitened direction, exact).
    comb_reference: str = "power"
    # Extra delay of the decision-directed update beyond the prefilter span.
    comb_update_delay: int = 2
    # Decision-directed phase on or off (off trains on the midamble only).
    comb_decision_directed: bool = True
    rls_delta: float = 2.0**-7  # initial inverse factor is I / sqrt(delta) times the input scale
    lag_nominal: int = 18  # sync lag of a zero-delay path
    integer_back_end: bool = False  # sync and channel estimator in the units' integers
    extra_lags: int = 13  # lags past the 33 window starts (2L - 1 for L = 7)

    @property
    def mon4(self):
        return self.combiner == "rls"
