#!/usr/bin/env python3
"""Stimulus and expected results of the sync testbench.

usage: sync_gen.py MODE CASEDIR [--antennas N] [--count N] [--seed N]
"""

import argparse
import math
import os
import sys

import numpy as np

import sync_model as model
import sync_signal as sig

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir, "chanest"))
import chanest_model as est_model  # noqa: E402
from gen_chanest import offset_residuals, pinv_table  # noqa: E402

# CATEGORY KINDS
KIND_NONE = 0  # bit-exact checks only
KIND_BURST = 1  # timing within half a sample, modulation and TSC right, not no-burst
KIND_EMPTY = 2  # flagged no-burst
KIND_AMBIGUOUS = 3  # flagged ambiguous
KIND_CLEAN = 4  # neither no-burst nor ambiguous
KIND_MODTSC = 5  # modulation and TSC right, not no-burst
KIND_UNFLAGGED = 6  # not ambiguous

SEGMENT_LEAD = 32  # samples written before the region
SEGMENT_LEN = model.REGION_LEN + 64
MIDAMBLE_SEEDS = (7, 8)
TRAINING_STARTS = (61, 50)
NUM_REGIONS = 70
RATE_EBN0 = 3.0
COCHANNEL_EBN0 = 10.0
MAX_OFFSET_HZ = 1000.0
SYMBOL_RATE = 1625e3 / 6
RESET_RATIOS = (11, 112)
LATE5_ESN0 = 30.0
URBAN6_ESN0 = 30.0
# Lags the LS window must keep on either side of each path's noiseless peak. On urban6 the
# -8 and -10 dB paths need only their peak lag: the pulse one lag (half a symbol) from the
# peak is 2.2 dB down, so that lag carries at most 14.4 and 16.4 dB less than the whole
# channel, and the least residual may give the room to the other side of the channel.
PATH_MARGINS = {"late5": (1, 1), "urban6": (1, 1, 1, 1, 0, 0)}
SEARCH_SAMPLES = 16.0  # +-8 symbols around nominal
PAIRS_FLAGGED_PERMILLE = {4: 988, 1: 670}  # pairs beside the target, by antennas


class Case:
    def __init__(self, category):
        self.category = category
        self.modulation = 0
        self.tsc = 0
        self.bank = 0
        self.nominal = 40
        self.half = 0
        self.present = False
        self.offset_hz = 0.0  # carrier offset
        self.truth = 0.0  # samples against nominal
        self.window_i = None
        self.window_q = None
        self.channel_lags = (-1, -1)  # lags the LS window must hold, -1 for no check


class Setup:
    def __init__(self, antennas, seed, num_taps=(7, 7), ratios=RESET_RATIOS):
        self.antennas = antennas
        self.rng = np.random.default_rng(seed)
        self.mids = [sig.search_midambles(s) for s in MIDAMBLE_SEEDS]
        self.words = [[sig.midamble_word(m) for m in bank] for bank in self.mids]
        self.num_taps = list(num_taps)
        self.ratios = ratios
        self.categories = []
        self.cases = []

    def tables(self):
        return model.Tables(self.words, list(TRAINING_STARTS), self.num_taps)

    def pinv(self, bank, tsc):
        return pinv_table(self.words[bank][tsc], model.window_len(self.num_taps[bank]) // 2)

    def category(self, name, kind, threshold):
        self.categories.append((name, kind, threshold))
        return len(self.categories) - 1


# WINDOWS
def burst_window(setup, case, bursts, ebn0_db, noise=True):
    """Window buffer of one job. bursts is a list of (modulation, tsc, profile, offset, power_db)."""
    rng = setup.rng
    ant = setup.antennas
    fine_len = sig.BUFFER_LEN * sig.DECIM + len(sig.RX_FILTER) - 1
    clean = np.zeros((ant, fine_len), dtype=complex)
    truth = None
    for mod, tsc, profile, offset, power_db in bursts:
        delays, gains = sig.draw_channel(rng, profile, ant)
        gains = gains * 10.0 ** (power_db / 20.0)
        sym = sig.burst_symbols(rng, mod, setup.mids[case.bank][tsc], TRAINING_STARTS[case.bank])
        start = case.nominal + 0.5 * case.half + offset
        clean += sig.synthesize(rng, sym, delays, gains, start)
        if truth is None:
            truth = sig.true_peak(delays, gains, offset)
    if case.offset_hz:
        seconds = (np.arange(fine_len) - sig.RX_DELAY) / sig.FINE / SYMBOL_RATE
        clean = clean * np.exp(2j * np.pi * case.offset_hz * seconds)[None, :]
    ref_mod = bursts[0][0] if bursts else 0
    esn0 = sig.esn0_from_ebn0(ebn0_db, ref_mod) if noise else 200.0
    y = sig.receive(rng, clean, esn0, ant)
    case.window_i, case.window_q = sig.quantize(y)
    case.truth = 0.0 if truth is None else truth


def random_burst_case(setup, cat, ebn0_db, profile, mod=None, tsc=None, offset=None, bank=0, nominal=None):
    rng = setup.rng
    case = Case(cat)
    case.bank = bank
    case.modulation = int(rng.integers(2)) if mod is None else mod
    case.tsc = int(rng.integers(8)) if tsc is None else tsc
    case.half = int(rng.integers(2))
    case.nominal = 2 * sig.WIN_PRE if nominal is None else nominal
    off = rng.uniform(-16.0, 16.0) if offset is None else offset
    case.offset_hz = rng.uniform(-MAX_OFFSET_HZ, MAX_OFFSET_HZ)
    case.present = True
    burst_window(setup, case, [(case.modulation, case.tsc, profile, off, 0.0)], ebn0_db)
    return case


def channel_lags(setup, case, profile, offset):
    """First and last lag that the LS window must hold: the noiseless peak of every path with
    the profile's margins. (-1, -1) where the channel does not fit the window or the lags."""
    delays = np.asarray(sig.PROFILES[profile][0], dtype=float)
    first, last = model.NUM_LAGS, -1
    for d, margin in zip(delays, PATH_MARGINS[profile]):
        peak = sig.true_peak(np.array([d]), np.ones((1, 1)), offset) + 0.5 * case.half
        lag = int(math.floor(model.LAG_NOMINAL + peak + 0.5))
        first, last = min(first, lag - margin), max(last, lag + margin)
    span = model.window_len(setup.num_taps[case.bank])
    if first < 0 or last > model.NUM_LAGS - 1 or last - first + 1 > span:
        return -1, -1
    return first, last


def empty_case(setup, cat, ebn0_db, nominal=None):
    case = Case(cat)
    case.half = int(setup.rng.integers(2))
    case.nominal = 2 * sig.WIN_PRE if nominal is None else nominal
    burst_window(setup, case, [], ebn0_db)
    # Noise only: the level is set as if a burst at this Eb/N0 were present.
    return case


# MODES
def mode_exact(setup, count):
    """Random settings, levels and channels, checked bit for bit."""
    rng = setup.rng
    cat = setup.category("exact", KIND_NONE, 0)
    setup.num_taps = [int(rng.integers(1, 8)), 0]  # bank 1 uses 0, which acts as 7
    setup.ratios = (int(rng.integers(16, 64)), int(rng.integers(8, 256)))
    profiles = list(sig.PROFILES)
    for k in range(count):
        kind = k % 10
        bank = int(rng.integers(2))
        nominal = int(rng.integers(20, 70))
        if kind == 0:
            case = empty_case(setup, cat, rng.uniform(-3, 10), nominal)
        elif kind == 1:
            # Saturating input
            case = random_burst_case(setup, cat, 40.0, "single", bank=bank, nominal=nominal)
            case.window_i = np.clip(case.window_i * 8, -2048, 2047)
            case.window_q = np.clip(case.window_q * 8, -2048, 2047)
        elif kind == 2:
            case = Case(cat)
            case.bank = bank
            case.nominal = nominal
            case.window_i = np.zeros((setup.antennas, sig.BUFFER_LEN), dtype=np.int64)
            case.window_q = np.zeros((setup.antennas, sig.BUFFER_LEN), dtype=np.int64)
        elif kind == 3:
            # Same-midamble pair, so that the ambiguity limit is met and missed at random ratios
            case = Case(cat)
            case.bank = bank
            case.nominal = nominal
            case.modulation = int(rng.integers(2))
            case.tsc = int(rng.integers(8))
            case.half = int(rng.integers(2))
            delay = rng.uniform(12.0, 32.0)
            first = rng.uniform(-16.0, 16.0 - delay)
            burst_window(setup, case, [(case.modulation, case.tsc, "single", first, 0.0),
                                       (case.modulation, case.tsc, "single", first + delay, rng.uniform(-6.0, 0.0))],
                         rng.uniform(3, 30))
        else:
            profile = profiles[int(rng.integers(len(profiles)))]
            case = random_burst_case(setup, cat, rng.uniform(-2, 30), profile, bank=bank, nominal=nominal)
        setup.cases.append(case)


def mode_rate(setup, count, profiles, empties):
    """Detection at Eb/N0 3 dB per profile, the search edges and empty windows.

    Single-path bursts must have timing, modulation and TSC right, multipath bursts
    modulation and TSC, and neither may be flagged no-burst. Empty windows must be.
    """
    rng = setup.rng
    names = [p for p in profiles if p != "edges"]
    per = max(count // len(profiles), 1)
    for name in names:
        kind = KIND_BURST if name == "single" else KIND_MODTSC
        cat = setup.category(f"{name} {RATE_EBN0:g} dB", kind, 995)
        for _ in range(per):
            setup.cases.append(random_burst_case(setup, cat, RATE_EBN0, name))
    if "edges" in profiles:
        cat_single = setup.category(f"single path within 1 symbol of +-8 symbols {RATE_EBN0:g} dB", KIND_BURST, 995)
        cat_late = setup.category(f"late5 from +6 to +8 symbols {RATE_EBN0:g} dB", KIND_MODTSC, 995)
        for k in range(per):
            if k % 2:
                setup.cases.append(random_burst_case(setup, cat_late, RATE_EBN0, "late5", offset=rng.uniform(12.0, 16.0)))
            else:
                off = float(rng.choice((-1.0, 1.0))) * rng.uniform(14.0, 16.0)
                setup.cases.append(random_burst_case(setup, cat_single, RATE_EBN0, "single", offset=off))
    if empties:
        cat = setup.category("empty window, noise of a 3 dB burst", KIND_EMPTY, 990)
        for _ in range(empties):
            setup.cases.append(empty_case(setup, cat, RATE_EBN0))


def mode_corner(setup, count):
    """Blind TSC, edges, late burst, empty slots and the co-channel interferer."""
    rng = setup.rng
    cat_tsc = setup.category("every TSC and modulation, 10 dB", KIND_BURST, 1000)
    for rep in range(2):
        for mod in range(2):
            for tsc in range(8):
                setup.cases.append(random_burst_case(setup, cat_tsc, 10.0, "single", mod, tsc, bank=rep))
    cat_edge = setup.category("search edges at +-8 symbols, 10 dB", KIND_BURST, 1000)
    for off in (-16.0, -15.7, -15.5, 15.5, 15.7, 16.0) * 2:
        setup.cases.append(random_burst_case(setup, cat_edge, 10.0, "single", offset=off))
    cat_late = setup.category("weak lead, main tap 5 symbols later, +8 symbols, 10 dB", KIND_BURST, 1000)
    for off in (14.0, 15.0, 15.5, 16.0) * 3:
        setup.cases.append(random_burst_case(setup, cat_late, 10.0, "late5", offset=off))
    cat_empty = setup.category("empty slot, noise only", KIND_EMPTY, 0)
    for _ in range(count // 2):
        setup.cases.append(empty_case(setup, cat_empty, RATE_EBN0))
    cat_miss = setup.category("urban6 burst at 3 dB, detection", KIND_NONE, 0)
    for _ in range(count // 2):
        setup.cases.append(random_burst_case(setup, cat_miss, RATE_EBN0, "urban6"))
    cochannel_cases(setup, 16, 0)


def cochannel_cases(setup, count, threshold, delays=(16.0, 32.0)):
    """Equal-power pairs with the same midamble, delay in samples, both within +-8 symbols."""
    rng = setup.rng
    cat = setup.category(f"equal-power co-channel, same midamble, {COCHANNEL_EBN0:g} dB", KIND_AMBIGUOUS, threshold)
    for _ in range(count):
        case = Case(cat)
        case.modulation = int(rng.integers(2))
        case.tsc = int(rng.integers(8))
        case.nominal = 2 * sig.WIN_PRE
        case.half = int(rng.integers(2))
        case.offset_hz = rng.uniform(-MAX_OFFSET_HZ, MAX_OFFSET_HZ)
        delay = rng.uniform(*delays)
        first = rng.uniform(-16.0, 16.0 - delay)
        burst_window(setup, case, [(case.modulation, case.tsc, "single", first, 0.0),
                                   (case.modulation, case.tsc, "single", first + delay, 0.0)], COCHANNEL_EBN0)
        setup.cases.append(case)


def mode_cochannel(setup, count):
    """Co-channel pairs 8 to 16 symbols apart against bursts of the detection target, which
    must not be flagged."""
    cochannel_cases(setup, count // 2, 995)
    profiles = ["single"] + [p for p in sig.PROFILES if p != "single"]
    cat = setup.category(f"single and multipath bursts {RATE_EBN0:g} dB, not ambiguous", KIND_UNFLAGGED, 995)
    for k in range(count - count // 2):
        setup.cases.append(random_burst_case(setup, cat, RATE_EBN0, profiles[k % len(profiles)]))


def target_cases(setup, count, bank, name):
    """Bursts of the detection target, none of which may be flagged ambiguous on more than 0.5 %."""
    cat = setup.category(f"target {RATE_EBN0:g} dB, {name} midambles, not ambiguous", KIND_UNFLAGGED, 995)
    for _ in range(count):
        setup.cases.append(random_burst_case(setup, cat, RATE_EBN0, "single", bank=bank))


def load_midambles(setup, mids):
    setup.mids = mids
    setup.words = [[sig.midamble_word(m) for m in bank] for bank in mids]


def mode_target(setup, count, set_seed):
    """The detection target with the project's midambles in bank 0 and a set drawn at random
    in bank 1."""
    load_midambles(setup, [sig.project_midambles(), sig.random_midambles(set_seed)])
    for bank, name in enumerate(("project", "random")):
        target_cases(setup, count // 2, bank, name)


def mode_cochannel_target(setup, pairs, count):
    """Co-channel pairs on the testbench's set in bank 0 against the detection target on the
    project's midambles in bank 1."""
    load_midambles(setup, [setup.mids[0], sig.project_midambles()])
    cochannel_cases(setup, pairs, PAIRS_FLAGGED_PERMILLE[setup.antennas])
    target_cases(setup, count, 1, "project")


def mode_late5(setup, count):
    """8PSK and GMSK on late5 at Es/N0 30 dB, the project's midambles in bank 0.

    Two of three bursts have the main path from nominal to +8 symbols, the rest the whole
    channel anywhere within +-8 symbols. The LS window of each must hold both paths.
    """
    rng = setup.rng
    load_midambles(setup, [sig.project_midambles(), setup.mids[1]])
    delays, powers, _ = sig.PROFILES["late5"]
    main = 2.0 * delays[int(np.argmax(powers))]
    spread = 2.0 * (max(delays) - min(delays))
    cat_late = setup.category(f"late5 Es/N0 {LATE5_ESN0:g} dB, main path 0 to +8 symbols", KIND_MODTSC, 0)
    cat_any = setup.category(f"late5 Es/N0 {LATE5_ESN0:g} dB, channel within +-8 symbols", KIND_MODTSC, 0)
    for k in range(count):
        mod = 0 if k % 4 == 3 else 1
        if k % 3 == 2:
            cat = cat_any
            offset = rng.uniform(-SEARCH_SAMPLES, SEARCH_SAMPLES - spread)
        else:
            cat = cat_late
            offset = rng.uniform(0.0, SEARCH_SAMPLES) - main
        ebn0 = LATE5_ESN0 - sig.esn0_from_ebn0(0.0, mod)
        case = random_burst_case(setup, cat, ebn0, "late5", mod=mod, offset=offset, bank=int(rng.integers(2)))
        case.channel_lags = channel_lags(setup, case, "late5", offset)
        setup.cases.append(case)


def mode_urban6(setup, count):
    """8PSK on urban6 at Es/N0 30 dB, the project's midambles in bank 0, the whole channel
    within +-8 symbols and inside the lags. The LS window of each must hold every path."""
    rng = setup.rng
    load_midambles(setup, [sig.project_midambles(), setup.mids[1]])
    delays = sig.PROFILES["urban6"][0]
    spread = 2.0 * (max(delays) - min(delays))
    cat = setup.category(f"urban6 8PSK Es/N0 {URBAN6_ESN0:g} dB, channel within +-8 symbols", KIND_MODTSC, 0)
    ebn0 = URBAN6_ESN0 - sig.esn0_from_ebn0(0.0, 1)
    while len(setup.cases) < count:
        offset = rng.uniform(-SEARCH_SAMPLES, SEARCH_SAMPLES - spread)
        case = random_burst_case(setup, cat, ebn0, "urban6", mod=1, offset=offset, bank=int(rng.integers(2)))
        case.channel_lags = channel_lags(setup, case, "urban6", offset)
        if case.channel_lags[0] >= 0:
            setup.cases.append(case)


def mode_flow(setup, count):
    """Random bursts for the reset, backpressure and cycle-count runs."""
    rng = setup.rng
    cat = setup.category("flow", KIND_NONE, 0)
    for k in range(count):
        if k % 5 == 4:
            setup.cases.append(empty_case(setup, cat, 3.0))
        else:
            setup.cases.append(random_burst_case(setup, cat, rng.uniform(0, 20), "single", bank=int(rng.integers(2))))


def reset_events(setup, count):
    """Clears and hardware resets at random points of random jobs."""
    rng = setup.rng
    events = []
    job = 3
    while job < count - 3:
        kind = int(rng.integers(2))
        events.append((job, int(rng.integers(0, 2200)), kind, int(rng.integers(1, 6))))
        job += int(rng.integers(3, 8))
    return events


# OUTPUT
def sample_words(case, antennas, start, length):
    lines = []
    for n in range(length):
        addr = (start + n) & model.ADDR_MASK
        word = 0
        for a in range(antennas):
            i = int(case.window_i[a, addr]) & 0xFFF
            q = int(case.window_q[a, addr]) & 0xFFF
            word |= ((q << 12) | i) << (24 * a)
        lines.append(f"{word:x}")
    return lines


def candidates(setup, case, r):
    """starts and the first candidate's mid_start from l*, to check the model's own."""
    span = model.window_len(setup.num_taps[case.bank])
    first = max(r["peak_lag"] - span + 1, 0)
    last = min(r["peak_lag"], model.NUM_LAGS - span)
    p0 = case.nominal + 2 * TRAINING_STARTS[case.bank]
    return last - first, (p0 + first - model.LAG_NOMINAL + span - 2) & model.ADDR_MASK


def final_decision(setup, case, r):
    """No-burst and ambiguous flags after the channel estimator's presence decision, and the
    mid_start of the start that its search chooses."""
    if r["no_burst"]:
        return 1, 0, r["mid_start"]
    taps = model.window_len(setup.num_taps[case.bank]) // 2
    word = setup.words[case.bank][r["tsc"]]
    table = setup.pinv(case.bank, r["tsc"])
    found = est_model.search(case.window_i, case.window_q, r["mid_start"], r["starts"], r["modulation"], taps, word,
                             lambda k, n: table[k, n], setup.antennas)
    if r["starts"] > 0:
        q, _ = offset_residuals(case.window_i, case.window_q, r["mid_start"], r["starts"] + 2, r["modulation"], taps,
                                word, table, setup.antennas)
        own = q[:-1] + q[1:]
        if list(own) != list(found["residuals"]) or found["choice"] != int(np.argmin(own)):
            raise SystemExit("the estimator model's search differs from the generator's")
    noise_total = est_model.residual_noise(case.window_i, case.window_q, found["mid_start"] - 2 * (taps - 1),
                                           r["modulation"], taps, word, table, setup.antennas)
    found_burst = est_model.present(r["peak_energy"], r["region_energy"], noise_total, setup.ratios[0],
                                    setup.antennas, r["ambiguous"])
    return (0, r["ambiguous"], found["mid_start"]) if found_burst else (1, 0, found["mid_start"])


def write_pinv(setup, casedir):
    """The pseudo-inverse memory, {bank, tsc, tap, index}, with each bank at its own L."""
    mem = np.zeros(4096, dtype=np.int64)
    for bank in range(2):
        for tsc in range(8):
            table = setup.pinv(bank, tsc)
            for k in range(table.shape[0]):
                for n in range(table.shape[1]):
                    mem[(bank << 11) | (tsc << 8) | (k << 5) | n] = table[k, n]
    with open(os.path.join(casedir, "pinv.hex"), "w") as f:
        f.write("".join(f"{int(v) & 0xFFFF:04x}\n" for v in mem))


def write_case(setup, casedir, events):
    tables = setup.tables()
    nb, amb = setup.ratios
    with open(os.path.join(casedir, "config.txt"), "w") as f:
        f.write(f"{len(setup.cases)} {nb} {amb} {len(setup.categories)} {len(events)}\n")
        for b in range(2):
            words = " ".join(f"{w:x}" for w in setup.words[b])
            f.write(f"{TRAINING_STARTS[b]} {setup.num_taps[b]} {words}\n")
        for name, kind, threshold in setup.categories:
            f.write(f"{kind} {threshold} {name.replace(' ', '_')}\n")
        for job, delay, kind, length in events:
            f.write(f"{job} {delay} {kind} {length}\n")
    checked = 0
    missed = 0
    unjudged = 0
    with open(os.path.join(casedir, "jobs.txt"), "w") as fj, open(os.path.join(casedir, "expect.txt"), "w") as fe:
        for k, case in enumerate(setup.cases):
            job = model.Job(case.nominal, case.half, case.bank, case.window_i, case.window_q)
            r = model.decide(job, tables, nb, amb, setup.antennas)
            if candidates(setup, case, r) != (r["starts"], r["mid_start"]):
                raise SystemExit(f"job {k}: the sync model's candidate starts differ from l*")
            final_no_burst, final_ambiguous, final_mid = final_decision(setup, case, r)
            region = k % NUM_REGIONS
            carrier = region % 35
            buffer = region // 35
            start = (case.nominal + 2 * TRAINING_STARTS[case.bank] - model.REGION_LEAD - SEGMENT_LEAD) & model.ADDR_MASK
            fj.write(f"{k} {carrier} {k // 8} {k % 8} {buffer} {case.nominal} {case.half} {case.bank} "
                     f"{case.category} {start} {SEGMENT_LEN}\n")
            fj.write("\n".join(sample_words(case, setup.antennas, start, SEGMENT_LEN)) + "\n")
            truth = int(round(case.truth * 256))
            fe.write(f"{k} {r['no_burst']} {r['ambiguous']} {r['modulation']} {r['tsc']} {r['mid_start']} "
                     f"{r['timing']} {r['peak_energy']:x} {r['region_energy']:x} "
                     f"{int(case.present)} {case.modulation} {case.tsc} {truth} "
                     f"{final_no_burst} {final_ambiguous} {case.channel_lags[0]} {case.channel_lags[1]} "
                     f"{r['starts']} {final_mid}\n")
            first, last = case.channel_lags
            if first >= 0 and (r["modulation"], r["tsc"]) != (case.modulation, case.tsc):
                unjudged += 1
            elif first >= 0:
                span = model.window_len(setup.num_taps[case.bank])
                nominal_mid = case.nominal + 2 * TRAINING_STARTS[case.bank]
                ls_start = (final_mid - nominal_mid + model.LAG_NOMINAL - (span - 2)) & model.ADDR_MASK
                checked += 1
                missed += not (ls_start <= first and ls_start + span - 1 >= last)
    write_pinv(setup, casedir)
    return checked, missed, unjudged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=("exact", "rate", "corner", "cochannel", "target", "cochannel_target", "late5",
                                           "urban6", "flow", "reset"))
    parser.add_argument("casedir")
    parser.add_argument("--antennas", type=int, default=4)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ambiguity-ratio", type=int, default=RESET_RATIOS[1])
    parser.add_argument("--set-seed", type=int, default=3, help="random midamble set of the target mode")
    parser.add_argument("--empty", type=int, default=0, help="empty windows of the rate mode")
    parser.add_argument("--profiles", default="single", help="comma-separated profiles of the rate mode, or edges")
    parser.add_argument("--pairs", type=int, default=800, help="co-channel pairs of the cochannel_target mode")
    args = parser.parse_args()

    os.makedirs(args.casedir, exist_ok=True)
    setup = Setup(args.antennas, args.seed, ratios=(RESET_RATIOS[0], args.ambiguity_ratio))
    events = []
    if args.mode == "exact":
        mode_exact(setup, args.count)
    elif args.mode == "rate":
        mode_rate(setup, args.count, args.profiles.split(","), args.empty)
    elif args.mode == "corner":
        mode_corner(setup, args.count)
    elif args.mode == "cochannel":
        mode_cochannel(setup, args.count)
    elif args.mode == "target":
        mode_target(setup, args.count, args.set_seed)
    elif args.mode == "cochannel_target":
        mode_cochannel_target(setup, args.pairs, args.count)
    elif args.mode == "late5":
        mode_late5(setup, args.count)
    elif args.mode == "urban6":
        mode_urban6(setup, args.count)
    else:
        mode_flow(setup, args.count)
        if args.mode == "reset":
            events = reset_events(setup, args.count)
    checked, missed, unjudged = write_case(setup, args.casedir, events)
    print(f"{args.mode}: {len(setup.cases)} jobs, {args.antennas} antennas, {len(events)} resets")
    if checked or unjudged:
        print(f"model: the chosen LS window misses the channel on {missed} of {checked} bursts, "
              f"{unjudged} not judged (modulation or TSC wrong)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
