import math

# SIZES
ZPAD = 16
ZLEN = 180
MAX_TAPS = 7
MAX_STREAMS = 8
MAX_ANT = 4
NOISE_FLOOR_DB = -8192
FULL_SCALE_DB = 5394  # 1/64 dB of a full-scale 12-bit sample with 3 fraction bits
GAIN_STEP_DB = 32  # 1/64 dB per 0.5 dB gain code
NOISE_DB_TOL_MILLI = 565  # half a 1/64 dB step plus 0.001 dB, in 1/1000 step

# DEROTATOR
# Phase p of window sample w is -w * step modulo 32 in pi/16 steps, Q1.14 table.
ROT_STEP = (4, 3)  # GMSK, 8PSK
ROT_ONE = 1 << 14
ROT_COS = [int(math.floor(ROT_ONE * math.cos(p * math.pi / 16) + 0.5)) for p in range(32)]
ROT_SIN = [int(math.floor(ROT_ONE * math.sin(p * math.pi / 16) + 0.5)) for p in range(32)]


def derotate(y_i, y_q, index, modulation):
    phase = (-(index & 31) * ROT_STEP[modulation]) % 32
    c = ROT_COS[phase]
    s = ROT_SIN[phase]
    d_i = (y_i * c - y_q * s + 1024) >> 11
    d_q = (y_i * s + y_q * c + 1024) >> 11
    return d_i, d_q


def ideal_derotate(y_i, y_q, index, modulation):
    angle = -(index & 31) * ROT_STEP[modulation] * math.pi / 16
    z = complex(y_i, y_q) * complex(math.cos(angle), math.sin(angle)) * 8
    return z.real, z.imag


# BURST POSITION
def taps_used(num_taps):
    return 7 if num_taps == 0 else num_taps


# mid_start is the window sample of training symbol L - 1, so burst symbol n sits L - 1 symbols
# earlier and lines up with the first channel tap.
def window_sample(mid_start, train_start, num_taps, entry, phase):
    return mid_start - 2 * (taps_used(num_taps) - 1) + 2 * (entry - ZPAD - train_start) + phase


def sample_kept(w, length, guard_open, guard_close):
    return 0 <= w < length and guard_open <= w < guard_close


def load_burst(job, window, train_start, num_ant):
    """Read addresses in issue order and the buffer image {phase, entry} -> per-antenna sample."""
    addresses = []
    image = {}
    for entry in range(ZLEN):
        for phase in range(2):
            w = window_sample(job["mid_start"], train_start, job["num_taps"], entry, phase)
            if sample_kept(w, job["length"], job["guard_open"], job["guard_close"]):
                addresses.append(w)
                samples = [derotate(*window[w][a], w, job["modulation"]) for a in range(num_ant)]
            else:
                addresses.append(0)
                samples = [(0, 0)] * num_ant
            image[(phase, entry)] = samples
    return addresses, image


# SELECTION
def stream_energy(taps, num_taps):
    return sum(i * i + q * q for i, q in taps[: taps_used(num_taps)])


def choose_stream(h, num_taps, num_streams):
    energies = [stream_energy(h[s], num_taps) for s in range(num_streams)]
    best = 0
    for s in range(1, num_streams):
        if energies[s] > energies[best]:
            best = s
    return best, energies


def noise_db_milli(sigma2, gain):
    """Input-referred noise in 1/64 dB times 1000, None for zero noise."""
    if sigma2 == 0:
        return None
    ideal = 640.0 * math.log10(sigma2) - FULL_SCALE_DB - GAIN_STEP_DB * gain
    return int(round(1000.0 * ideal))


def low_quality(no_burst, snr_db, loop_quality):
    return 1 if no_burst or snr_db < 16 * loop_quality else 0


def combined_taps(taps, num_taps):
    used = taps_used(num_taps)
    return [taps[k] if k < used else (0, 0) for k in range(MAX_TAPS)]
