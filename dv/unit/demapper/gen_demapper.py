"""Jobs, symbols and expected records for tb_demapper.

Usage: gen_demapper.py CASE FOLDER, with CASE one of gmsk, 8psk, flow.
"""

import sys
from pathlib import Path

import numpy as np

from demap_model import (METRIC_MAX, MIDAMBLE_LEN, Job, Tables, build_record, data_slot, decided_bit,
                         lane_masks, scale, to_words)

NUM_CARRIERS = 35
BURST_SYMBOLS = 148
SEEDS = {"gmsk": 3101, "8psk": 3102, "flow": 3103}

ZERO_JOB = 10
EVENT_NONE, EVENT_CLEAR, EVENT_RESET = 0, 1, 2
PLACE_SYMBOLS, PLACE_OUTPUT = 0, 1


# TABLES
def standard_layout(gmsk):
    # tail, data, stealing flag, training, stealing flag, data, tail; 8PSK counts the flags as data
    return [3, 57, 61, 88, 57, 148] if gmsk else [3, 58, 61, 87, 58, 148]


def random_layout(rng):
    burst_len = int(rng.integers(MIDAMBLE_LEN, BURST_SYMBOLS + 1))
    train_start = int(rng.integers(0, burst_len - MIDAMBLE_LEN + 1))
    kind = rng.integers(4)
    if kind == 0:
        # fields on either side of the training sequence
        left_start = int(rng.integers(0, train_start + 1))
        left_len = train_start - left_start
        right_start = train_start + MIDAMBLE_LEN
        right_len = int(rng.integers(0, burst_len - right_start + 1))
    elif kind == 1:
        # fields anywhere, possibly over the training sequence or past the burst end
        left_start, left_len = int(rng.integers(0, 160)), int(rng.integers(0, 120))
        right_start, right_len = int(rng.integers(0, 200)), int(rng.integers(0, 120))
    elif kind == 2:
        # long fields, more than 116 data symbols in all
        left_start, left_len = int(rng.integers(0, 20)), int(rng.integers(60, 256))
        right_start, right_len = int(rng.integers(0, 148)), int(rng.integers(60, 256))
    else:
        # empty fields
        left_start, left_len = int(rng.integers(0, 148)), 0
        right_start = int(rng.integers(0, 148))
        right_len = 0 if rng.integers(2) else int(rng.integers(1, 10))
    return [left_start, left_len, train_start, right_start, right_len, burst_len]


def random_labels(rng, mode):
    if mode == "gray" or (mode == "mixed" and rng.random() < 0.7):
        return [int(v) for v in rng.permutation(8)]
    return [int(v) for v in rng.integers(0, 8, 8)]


def random_tables(rng, gmsk, labels_mode):
    layout = standard_layout(gmsk) if rng.random() < 0.3 else random_layout(rng)
    labels = random_labels(rng, labels_mode)
    midambles = [int(v) for v in rng.integers(0, 1 << MIDAMBLE_LEN, 8)]
    return Tables(layout, labels, midambles)


# SYMBOLS
def metric_value(rng, level):
    """A hypothesis metric around the job's level, sometimes saturated."""
    r = rng.random()
    if r < 0.04:
        return (1 << 19) - 1
    if r < 0.06:
        return METRIC_MAX
    if r < 0.10:
        return int(rng.integers(0, 4))
    return int(min(METRIC_MAX, rng.integers(0, 2 * level + 2)))


def make_symbols(rng, job, tables, order):
    layout = tables.layout
    burst_len = min(layout[5], BURST_SYMBOLS)
    t0 = layout[2]
    level = job.level
    wrong_rate = float(rng.choice([0.0, 0.05, 0.3, 0.9]))
    states = 2 if job.gmsk else 8
    training = tables.midambles[job.tsc]

    def one(index):
        if t0 <= index < t0 + MIDAMBLE_LEN:
            bit = (training >> (index - t0)) & 1
            known = bit if job.gmsk else 4 * bit
            decision = known if rng.random() >= wrong_rate else int(rng.integers(states))
        else:
            decision = int(rng.integers(states))
        metrics = [metric_value(rng, level) for _ in range(states)]
        metrics[decision] = 0
        if rng.random() < 0.1:
            # a tie between two hypotheses at the best
            metrics[int(rng.integers(states))] = 0
        metrics += [METRIC_MAX] * (8 - states)
        error = int(min((1 << 19) - 1, rng.integers(0, level + 1))) if rng.random() > 0.03 else (1 << 19) - 1
        return (index, decision, metrics, error)

    training_order = list(range(t0, t0 + MIDAMBLE_LEN))
    right = list(range(burst_len - 1, t0 + MIDAMBLE_LEN - 1, -1))
    left = list(range(0, t0))
    indices = training_order + right + left
    if order == "shuffle":
        indices = [int(v) for v in rng.permutation(indices)]
    return [one(i) for i in indices]


def zero_symbols(rng, job, tables):
    """Data symbols whose metric difference is 0 or rounds to 0, so only the decision gives the sign."""
    t0 = tables.layout[2]
    states = 2 if job.gmsk else 8
    symbols = []
    for index, decision, metrics, error in job.symbols:
        if not t0 <= index < t0 + MIDAMBLE_LEN:
            decision = int(rng.integers(states))
            if rng.random() < 0.5:
                metrics = [0] * states
            else:
                metrics = [int(rng.choice([1, 3])) for _ in range(states)]
                metrics[decision] = 0
            metrics += [METRIC_MAX] * (8 - states)
        symbols.append((index, decision, metrics, error))
    return symbols


def zero_coverage(job, tables):
    """Soft values of decided 1 bits whose difference is 0, and of differences that round to 0."""
    g, h = scale(job.sigma2, job.soft_scale)
    exact = rounded = 0
    for index, decision, metrics, _ in job.symbols:
        if data_slot(index, tables.layout) is None:
            continue
        for lane, (ones, zeros) in enumerate(lane_masks(job, tables)):
            delta = min((metrics[x] for x in ones), default=METRIC_MAX) - \
                min((metrics[x] for x in zeros), default=METRIC_MAX)
            if delta == 0 and decided_bit(job, tables, decision, lane):
                exact += 1
            elif delta != 0 and (abs(delta) * g + (1 << (h - 1))) >> h == 0:
                rounded += 1
    return exact, rounded


def random_job(rng, gmsk, tables_both, no_burst_rate):
    job = Job()
    job.bank = int(rng.integers(2))
    job.gmsk = gmsk
    job.tsc = int(rng.integers(8))
    job.no_burst = bool(rng.random() < no_burst_rate)
    job.ambiguous = bool(rng.random() < 0.2)
    job.low_quality = bool(rng.random() < 0.2)
    job.settings_changed = bool(rng.random() < 0.2)
    job.carrier = int(rng.integers(0, NUM_CARRIERS)) if rng.random() < 0.95 else int(rng.integers(35, 64))
    job.frame = int(rng.integers(0, 1 << 22))
    job.slot = int(rng.integers(8))
    job.num_taps = int(rng.integers(8))
    job.ring = int(rng.integers(4))
    job.gain = int(rng.integers(128))
    job.clip_count = int(rng.integers(0, 512)) if rng.random() < 0.4 else 0
    job.power = 0 if rng.random() < 0.05 else int(rng.integers(1, 1 << int(rng.integers(1, 33))))
    job.timestamp = int(rng.integers(0, 1 << 62)) * 4 + int(rng.integers(4))
    job.nco_freq = int(rng.integers(0, 1 << 32))
    job.freq_error = int(rng.integers(-(1 << 31), 1 << 31))
    job.timing = int(rng.integers(-(1 << 15), 1 << 15))
    job.snr = int(rng.integers(-(1 << 15), 1 << 15))
    job.cir = int(rng.integers(-(1 << 15), 1 << 15))
    job.noise = int(rng.integers(-(1 << 15), 1 << 15))
    job.soft_scale = int(rng.choice([0, 1, 16, 16, 16, 40, 255])) if rng.random() < 0.5 else int(rng.integers(256))
    job.level = int(rng.choice([20, 300, 5000, 80000, 400000]))
    r = rng.random()
    if r < 0.05:
        job.sigma2 = int(rng.choice([0, 1, (1 << 32) - 1]))
    elif r < 0.4:
        job.sigma2 = int(rng.integers(1, 1 << int(rng.integers(1, 33))))
    else:
        # soft values spread over the 6-bit range and into saturation
        scale = 64 * max(job.soft_scale, 1) * job.level / 30 * rng.uniform(0.1, 4.0)
        job.sigma2 = int(min((1 << 32) - 1, max(1, scale)))
    return job


# CASE
def write_case(folder, name):
    rng = np.random.default_rng(SEEDS[name])
    if name == "gmsk":
        num_jobs, ready_pct, gap_pct, mods, no_burst_rate = 70, 75, 10, [True], 0.0
    elif name == "8psk":
        num_jobs, ready_pct, gap_pct, mods, no_burst_rate = 70, 75, 10, [False], 0.0
    else:
        num_jobs, ready_pct, gap_pct, mods, no_burst_rate = 60, 40, 30, [True, False], 0.25

    jobs, bank_tables, events = [], [], []
    ceiling_done = False
    for j in range(num_jobs):
        gmsk = bool(rng.choice(mods))
        both = [random_tables(rng, gmsk, "mixed" if name != "gmsk" else "gray") for _ in range(2)]
        job = random_job(rng, gmsk, both, no_burst_rate)
        if name == "flow":
            job.carrier = int(rng.choice([0, 5, 34]))
        order = "shuffle" if rng.random() < 0.3 else "equalizer"
        job.symbols = [] if job.no_burst else make_symbols(rng, job, both[job.bank], order)
        has_data = any(data_slot(sym[0], both[job.bank].layout) is not None for sym in job.symbols)
        if j >= 12 and not ceiling_done and has_data:
            # training slices with all metrics 0, so the signal estimate is 0 and the EVM tops out
            ceiling_done = True
            t0 = both[job.bank].layout[2]
            job.symbols = [(i, d, [0] * 8 if t0 <= i < t0 + MIDAMBLE_LEN else m, e if e else 1)
                           for i, d, m, e in job.symbols]
        if j == ZERO_JOB:
            job.no_burst = False
            job.soft_scale = 16
            job.sigma2 = 4096
            both[job.bank].layout = standard_layout(gmsk)
            job.symbols = make_symbols(rng, job, both[job.bank], order)
            job.symbols = zero_symbols(rng, job, both[job.bank])
            exact, rounded = zero_coverage(job, both[job.bank])
            if exact == 0 or rounded == 0:
                raise SystemExit(f"job {j}: {exact} zero differences on a decided 1, {rounded} rounded to 0")
            print(f"job {j}: {exact} zero differences on a decided 1, {rounded} rounded to 0")
        jobs.append(job)
        bank_tables.append(both)
        events.append((EVENT_NONE, 0, 0))

    # FIRST ACCESS AND RESETS
    # Events are placed on jobs of the flow case: a clear or reset after some symbols or after
    # some words of the record. An output event leaves at least two words unsent.
    if name == "flow":
        plan = [(8, EVENT_CLEAR, PLACE_SYMBOLS), (17, EVENT_RESET, PLACE_SYMBOLS),
                (26, EVENT_CLEAR, PLACE_OUTPUT), (35, EVENT_RESET, PLACE_OUTPUT),
                (44, EVENT_CLEAR, PLACE_OUTPUT), (52, EVENT_RESET, PLACE_SYMBOLS)]
        for j, kind, place in plan:
            job = jobs[j]
            if place == PLACE_SYMBOLS:
                job.no_burst = False
                if not job.symbols:
                    job.symbols = make_symbols(rng, job, bank_tables[j][job.bank], "equalizer")
                count = int(rng.integers(1, len(job.symbols)))
            else:
                words = len(to_words(build_record(job, bank_tables[j][job.bank], 0)))
                count = int(rng.integers(0, words - 1))
            events[j] = (kind, place, count)

    # EXPECTED RECORDS
    sequence = [0] * NUM_CARRIERS
    records = []
    for j, job in enumerate(jobs):
        kind = events[j][0]
        seq = sequence[job.carrier] if job.carrier < NUM_CARRIERS else 0
        rec = build_record(job, bank_tables[j][job.bank], seq)
        if kind != EVENT_NONE:
            sequence = [0] * NUM_CARRIERS
        elif job.carrier < NUM_CARRIERS:
            sequence[job.carrier] += 1
        records.append(rec)

    with open(folder / "jobs.txt", "w") as f:
        f.write(f"{num_jobs:x} {ready_pct:x} {gap_pct:x}\n")
        for j, job in enumerate(jobs):
            kind, place, count = events[j]
            fields = [job.bank, int(not job.gmsk), job.tsc, int(job.no_burst), int(job.ambiguous),
                      int(job.low_quality), int(job.settings_changed), job.carrier, job.frame, job.slot,
                      job.num_taps, job.ring, job.gain, job.clip_count, job.power, job.timestamp,
                      job.nco_freq, job.freq_error & 0xFFFFFFFF, job.timing & 0xFFFF, job.snr & 0xFFFF,
                      job.cir & 0xFFFF, job.noise & 0xFFFF, job.sigma2, job.soft_scale, kind, place, count]
            f.write(" ".join(f"{v:x}" for v in fields) + "\n")
            for t in bank_tables[j]:
                f.write(" ".join(f"{v:x}" for v in t.layout + t.labels + t.midambles) + "\n")
            f.write(f"{len(job.symbols):x}\n")
            for index, decision, metrics, error in job.symbols:
                f.write(" ".join(f"{v:x}" for v in [index, decision] + metrics + [error]) + "\n")

    with open(folder / "expected.txt", "w") as f:
        for j, rec in enumerate(records):
            words = to_words(rec)
            f.write(f"{len(words):x}\n")
            for w in words:
                f.write(f"{w:032x}\n")


if __name__ == "__main__":
    case, out = sys.argv[1], Path(sys.argv[2])
    out.mkdir(parents=True, exist_ok=True)
    write_case(out, case)
