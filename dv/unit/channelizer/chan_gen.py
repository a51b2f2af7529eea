#!/usr/bin/env python3
"""Usage: chan_gen.py TEST CASEDIR, with TEST such as tone4 or reset1 (case and antenna count)."""

import math
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).parent))
import chan_model as model  # noqa: E402

FS = 12.8e6
BIN_HZ = 200e3
FRAME = model.ADVANCE
LATENCY_BOUND = 900  # cycles from a frame's last sample to its last word
# A strobe in cycle t reaches words leaving in cycle t + 6, so an edge strobe placed against
# the frame's first word needs its carrier at least 8 carriers later to lie in the future.
EDGE_MARGIN = 8

KIND_START, KIND_RESET, KIND_CLEAR = 0, 1, 2
EV_SET, EV_STROBE, EV_EDGE = 0, 1, 2


# PROTOTYPES

def design_prototype(cutoff=140e3, beta=11.0):
    """Kaiser-windowed sinc with codes summing to about 2^22 (DC gain 64 in Q1.16)."""
    n = np.arange(model.PROTO_TAPS) - (model.PROTO_TAPS - 1) / 2
    h = np.sinc(2 * cutoff / FS * n) * np.kaiser(model.PROTO_TAPS, beta)
    h = h / h.sum() * model.NUM_BRANCHES
    return np.round(h * 2 ** 16).astype(np.int64)


def prototype_report(proto):
    f = np.linspace(0, FS / 2, 8001)
    e = np.exp(-2j * np.pi * np.outer(f, np.arange(len(proto))) / FS)
    db = 20 * np.log10(np.abs(e @ proto) / proto.sum() + 1e-30)
    return {
        "passband ripple to 90 kHz (dB)": db[f <= 90e3].max() - db[f <= 90e3].min(),
        "response at 100 kHz (dB)": db[np.searchsorted(f, 100e3)],
        "adjacent bin, 200 kHz and above (dB)": db[f >= 200e3].max(),
        "alias rejection, 300 kHz and above (dB)": -db[f >= 300e3].max(),
    }


# STIMULUS

class Segment:
    def __init__(self, kind, num_samples, period, jitter, tail, proto, settings,
                 check_ready=0, skew=0):
        self.kind = kind
        self.num_samples = num_samples
        self.period = period
        self.jitter = jitter
        self.tail = tail
        self.proto = np.asarray(proto, np.int64)
        self.settings = settings
        self.check_ready = check_ready
        self.skew = skew
        self.events = []
        self.samples = None  # [ant] complex arrays
        self.delays = None  # [ant] extra cycles before each sample is offered


def tones(num_samples, specs, rng):
    """Sum of complex tones; specs are (bin, offset Hz, amplitude)."""
    n = np.arange(num_samples)
    x = np.zeros(num_samples, complex)
    for bin_, offset, amplitude in specs:
        phase = rng.uniform(0, 2 * math.pi)
        x += amplitude * np.exp(1j * (2 * math.pi * (bin_ * BIN_HZ + offset) / FS * n + phase))
    return x


def quantize(x):
    re = np.clip(np.round(np.real(x)), -32768, 32767)
    im = np.clip(np.round(np.imag(x)), -32768, 32767)
    return re + 1j * im


def noise(num_samples, rms, rng):
    return rng.normal(0, rms, num_samples) + 1j * rng.normal(0, rms, num_samples)


def random_settings(rng, enabled=20):
    carriers = rng.choice(model.NUM_CARRIERS, size=enabled, replace=False)
    settings = []
    for c in range(model.NUM_CARRIERS):
        settings.append((int(c in carriers), int(rng.integers(0, 64))))
    return settings


def frame_strobes(seg, frame, carriers, rng, low=0, high=127, boundary=0.0):
    for c in carriers:
        seg.events.append({"frame": frame, "kind": "strobe", "carrier": int(c),
                           "gain": int(rng.integers(low, high + 1)),
                           "boundary": int(rng.random() < boundary)})


def edge_strobes(seg, frame, settings_now, rng, count=3):
    """Strobes timed against the first word of the frame, just in time or one cycle late."""
    enabled = [c for c in range(model.NUM_CARRIERS) if settings_now[c][0]]
    if len(enabled) < 2:
        return
    ref = enabled[0]
    targets = [c for c in range(ref + EDGE_MARGIN, model.NUM_CARRIERS)]
    rng.shuffle(targets)
    used = set()
    for c in targets[:count]:
        delta = int(rng.integers(0, 2))
        slot = c - ref + delta
        if slot in used:
            continue
        used.add(slot)
        seg.events.append({"frame": frame, "kind": "edge", "carrier": int(c), "ref": ref,
                           "delta": delta, "gain": int(rng.integers(0, 128)),
                           "boundary": int(rng.integers(0, 2))})


# CASES

def case_tone(num_ant, rng):
    proto = design_prototype()
    frames = 60
    num = frames * FRAME
    tone_bins = [50, 3, 20, 12, 37]
    empty_bins = [61, 52, 44, 27, 14, 7, 30, 58]
    offset = 37.3e3
    settings = [(0, 0)] * model.NUM_CARRIERS
    carriers = {}
    for i, b in enumerate(tone_bins):
        settings[i] = (1, b)
        carriers[i] = ("tone", b)
    for i, b in enumerate(empty_bins):
        settings[len(tone_bins) + i] = (1, b)
        carriers[len(tone_bins) + i] = ("empty", b)
    seg = Segment(KIND_START, num, 28, 2, 0, proto, settings)
    seg.samples = [quantize(tones(num, [(b, offset, 6000) for b in tone_bins], rng))
                   for _ in range(num_ant)]
    for c, (kind, _) in carriers.items():
        seg.events.append({"frame": 0, "kind": "strobe", "carrier": c,
                           "gain": 0 if kind == "tone" else 127, "boundary": 0})
    report = prototype_report(proto)
    mirrors = {(model.NUM_BRANCHES - b) % model.NUM_BRANCHES for b in tone_bins}
    tone_info = []
    for c, (kind, b) in carriers.items():
        if kind == "tone":
            tone_info.append((c, 1, 0))
        else:
            tone_info.append((c, 2 if b in mirrors else 0, 127))
    return [seg], report, tone_info


def case_random(num_ant, rng):
    segments = []
    protos = [rng.integers(-2 ** 13, 2 ** 13, model.PROTO_TAPS),
              rng.integers(-2 ** 17, 2 ** 17, model.PROTO_TAPS),
              design_prototype(cutoff=rng.uniform(100e3, 200e3), beta=rng.uniform(6, 12))]
    for index, proto in enumerate(protos):
        frames = 36
        num = frames * FRAME + int(rng.integers(0, FRAME))
        settings = random_settings(rng, enabled=int(rng.integers(10, 36)))
        seg = Segment(KIND_START if index == 0 else KIND_CLEAR, num, 28, 3, 0, proto, settings)
        seg.samples = [quantize(rng.uniform(-32768, 32767, num) + 1j * rng.uniform(-32768, 32767, num))
                       for _ in range(num_ant)]
        frame_strobes(seg, 0, range(model.NUM_CARRIERS), rng)
        for m in range(1, frames):
            for c in rng.choice(model.NUM_CARRIERS, size=4, replace=False):
                seg.events.append({"frame": m, "kind": "set", "carrier": int(c),
                                   "enable": int(rng.random() < 0.7),
                                   "bin": int(rng.integers(0, 64))})
            frame_strobes(seg, m, rng.choice(model.NUM_CARRIERS, size=6, replace=False), rng,
                          boundary=0.5)
        segments.append(seg)
    return segments, None, None


def case_rate(num_ant, rng, frames=400):
    proto = design_prototype()
    num = frames * FRAME
    settings = [(1, int(b)) for b in rng.integers(0, 64, model.NUM_CARRIERS)]
    seg = Segment(KIND_START, num, 28, 0, 0, proto, settings, check_ready=1)
    specs = [(int(b), rng.uniform(-80e3, 80e3), rng.uniform(500, 3000))
             for b in rng.integers(0, 64, 12)]
    seg.samples = [quantize(tones(num, specs, rng) + noise(num, 300, rng)) for _ in range(num_ant)]
    frame_strobes(seg, 0, range(model.NUM_CARRIERS), rng, 20, 60)
    for m in range(8, frames, 8):
        frame_strobes(seg, m, rng.choice(model.NUM_CARRIERS, size=5, replace=False), rng, 20, 60)
    return [seg], None, None


def case_burst(num_ant, rng, frames=150):
    proto = design_prototype()
    num = frames * FRAME
    settings = [(1, int(b)) for b in rng.integers(0, 64, model.NUM_CARRIERS)]
    seg = Segment(KIND_START, num, 0, 0, 0, proto, settings)
    specs = [(int(b), rng.uniform(-80e3, 80e3), rng.uniform(500, 3000))
             for b in rng.integers(0, 64, 12)]
    seg.samples = [quantize(tones(num, specs, rng) + noise(num, 300, rng)) for _ in range(num_ant)]
    frame_strobes(seg, 0, range(model.NUM_CARRIERS), rng, 20, 60)
    return [seg], None, None


def case_gain(num_ant, rng):
    proto = design_prototype()
    frames = 70
    num = frames * FRAME
    settings = [(1, int(b)) for b in rng.integers(0, 64, model.NUM_CARRIERS)]
    seg = Segment(KIND_START, num, 28, 1, 0, proto, settings)
    specs = [(settings[c][1], rng.uniform(-60e3, 60e3), rng.choice([30, 300, 3000, 9000]))
             for c in range(0, model.NUM_CARRIERS, 3)]
    seg.samples = [quantize(tones(num, specs, rng) + noise(num, 20, rng)) for _ in range(num_ant)]
    frame_strobes(seg, 0, range(model.NUM_CARRIERS), rng)
    now = list(settings)
    for m in range(1, frames):
        frame_strobes(seg, m, rng.choice(model.NUM_CARRIERS, size=10, replace=False), rng,
                      boundary=0.3)
        if m % 5 == 0:
            c = int(rng.integers(0, model.NUM_CARRIERS))
            b = int(rng.integers(0, 64))
            seg.events.append({"frame": m, "kind": "set", "carrier": c, "enable": 1, "bin": b})
            now[c] = (1, b)
        if m >= 2:
            edge_strobes(seg, m, now, rng)
    return [seg], None, None


def case_reset(num_ant, rng):
    proto = design_prototype()
    kinds = [KIND_START, KIND_RESET, KIND_CLEAR, KIND_RESET, KIND_CLEAR, KIND_CLEAR, KIND_RESET]
    segments = []
    for index, kind in enumerate(kinds):
        frames = int(rng.integers(20, 30))
        num = frames * FRAME + int(rng.integers(0, FRAME))
        settings = random_settings(rng, enabled=int(rng.integers(15, 36)))
        last = index == len(kinds) - 1
        nxt = kinds[index + 1] if not last else KIND_START
        tail = int(rng.integers(0, 28)) if nxt == KIND_RESET else 0
        seg = Segment(kind, num, 28, 3, tail, proto, settings)
        # different signals per antenna show any antenna skew
        seg.samples = []
        for ant in range(num_ant):
            specs = [(int(b), rng.uniform(-80e3, 80e3), 4000) for b in rng.integers(0, 64, 4)]
            seg.samples.append(quantize(tones(num, specs, rng) + noise(num, 1000, rng)))
        frame_strobes(seg, 0, range(model.NUM_CARRIERS), rng, 10, 60)
        for m in range(2, frames, 3):
            frame_strobes(seg, m, rng.choice(model.NUM_CARRIERS, size=5, replace=False), rng,
                          10, 60, boundary=0.5)
        segments.append(seg)
    return segments, None, None


def lag_profile(num_samples, rng, max_lag):
    """Lag of one source in samples: random levels held for a while, joined by ramps."""
    lag = np.zeros(num_samples)
    n = 0
    level = float(rng.integers(0, max_lag + 1))
    while n < num_samples:
        hold = int(rng.integers(40, 200))
        ramp = int(rng.integers(1, 80))
        target = float(rng.integers(0, max_lag + 1))
        end = min(num_samples, n + hold)
        lag[n:end] = level
        n = end
        end = min(num_samples, n + ramp)
        lag[n:end] = np.linspace(level, target, ramp, endpoint=False)[:end - n]
        n = end
        level = target
    return lag


def case_skew(num_ant, rng):
    """Sources offer their samples independently: each lags by its own changing number of
    samples (up to 70, past the FIFO depth) and has random gaps of up to 60 cycles."""
    proto = design_prototype()
    kinds = [KIND_START, KIND_CLEAR, KIND_RESET, KIND_CLEAR]
    period = 28
    segments = []
    for kind in kinds:
        frames = int(rng.integers(30, 40))
        num = frames * FRAME + int(rng.integers(0, FRAME))
        settings = random_settings(rng, enabled=int(rng.integers(15, 36)))
        seg = Segment(kind, num, period, 0, int(rng.integers(0, 28)), proto, settings, skew=1)
        seg.samples = []
        seg.delays = []
        for ant in range(num_ant):
            specs = [(int(b), rng.uniform(-80e3, 80e3), 4000) for b in rng.integers(0, 64, 4)]
            seg.samples.append(quantize(tones(num, specs, rng) + noise(num, 1000, rng)))
            lag = lag_profile(num, rng, 70)
            gaps = rng.integers(0, 61, num) * (rng.random(num) < 0.3)
            seg.delays.append(np.round(lag * period).astype(np.int64) + gaps)
        # Strobes only at the start: with bursts after a lag, a frame's input can arrive long
        # before the frame leaves, so later events would not land on a known frame.
        frame_strobes(seg, 0, range(model.NUM_CARRIERS), rng, 10, 60)
        segments.append(seg)
    return segments, None, None


CASES = {"tone": case_tone, "random": case_random, "rate": case_rate, "burst": case_burst,
         "gain": case_gain, "reset": case_reset, "skew": case_skew}


# FILES

def expected_words(seg, num_ant):
    frames = seg.num_samples // FRAME
    bins = [model.bank_bins(seg.samples[a], seg.proto, frames) for a in range(num_ant)]
    return model.carrier_words(bins, num_ant, seg.settings, seg.events, frames)


def event_line(index, ev):
    kind = {"set": EV_SET, "strobe": EV_STROBE, "edge": EV_EDGE}[ev["kind"]]
    return " ".join(str(v) for v in (
        index, ev["frame"], kind, ev["carrier"], ev.get("gain", 0), ev.get("boundary", 0),
        ev.get("enable", 0), ev.get("bin", 0), ev.get("ref", 0), ev.get("delta", 0)))


def main():
    test, casedir = sys.argv[1], pathlib.Path(sys.argv[2])
    name, num_ant = test[:-1], int(test[-1])
    rng = np.random.default_rng([ord(ch) for ch in test])
    segments, report, tone_info = CASES[name](num_ant, rng)
    casedir.mkdir(parents=True, exist_ok=True)

    cfg = [f"{num_ant} {len(segments)} {LATENCY_BOUND}"]
    events = []
    inputs = []
    delays = []
    expect = []
    clipped = 0
    for index, seg in enumerate(segments):
        cfg.append(" ".join(str(v) for v in (seg.kind, seg.num_samples, seg.period, seg.jitter,
                                             seg.tail, seg.check_ready, seg.skew)))
        (casedir / f"proto_{index}.txt").write_text("\n".join(str(int(c)) for c in seg.proto) + "\n")
        (casedir / f"settings_{index}.txt").write_text(
            "\n".join(f"{en} {b}" for en, b in seg.settings) + "\n")
        for ev in seg.events:
            events.append(event_line(index, ev))
        for n in range(seg.num_samples):
            inputs.append(" ".join(f"{int(np.real(seg.samples[a][n]))} {int(np.imag(seg.samples[a][n]))}"
                                   for a in range(num_ant)))
            delays.append(" ".join(str(int(seg.delays[a][n])) if seg.delays else "0"
                                   for a in range(num_ant)))
        for w in expected_words(seg, num_ant):
            clipped += w["clipped"]
            expect.append(" ".join(str(v) for v in (index, w["frame"], w["carrier"], w["clipped"],
                                                    *w["sample"])))
    (casedir / "cfg.txt").write_text("\n".join(cfg) + "\n")
    (casedir / "events.txt").write_text("\n".join(events) + ("\n" if events else ""))
    (casedir / "input.txt").write_text("\n".join(inputs) + "\n")
    (casedir / "delay.txt").write_text("\n".join(delays) + "\n")
    (casedir / "expect.txt").write_text("\n".join(expect) + "\n")
    lines = []
    if report:
        lines += [f"{key}: {value:.2f}" for key, value in report.items()]
    (casedir / "report.txt").write_text("\n".join(lines) + ("\n" if lines else ""))
    tones_text = "" if not tone_info else "\n".join(f"{c} {t} {g}" for c, t, g in tone_info) + "\n"
    (casedir / "tones.txt").write_text(tones_text)
    print(f"channelizer {test}: {len(segments)} segments, {len(expect)} words, "
          f"{clipped} clipped, {len(events)} events")
    for line in lines:
        print(f"  {line}")


if __name__ == "__main__":
    main()
