#!/usr/bin/env python3
"""Bursts for the back-end BER runs, and the figures from their records.

usage: gen_ber.py case OUTDIR SCENE MODULATION EBN0 BURSTS SEED [dump] [offset=HZ]
       gen_ber.py score SUMMARY CASEDIR...
       gen_ber.py stages CASEDIR
       gen_ber.py tap CASEDIR
"""

import json
import math
import os
import pickle
import sys
from types import SimpleNamespace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "unit", "combiner"))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import gen_combiner as GC  # noqa: E402
from pyrmodel import combiner, equalizer, measure, prefilter, receiver, stimulus  # noqa: E402
from pyrmodel import params as P  # noqa: E402
from pyrmodel.stimulus import GMSK, PSK8  # noqa: E402

PROFILES = ("single", "two_path", "urban6", "weak_lead")
SETTINGS = (GC.LAMBDA_RESET, 7, 7, GC.LOOP_QUALITY)
LEVEL = 300.0  # rms per antenna on the 12-bit scale, as the combiner tests use
OFFSET_HZ = 1000.0
TARGET = 1e-2
GAP_TARGET_DB = 0.3
MIN_ERRORS = 100  # at each of the two points that bracket the target
ARRAY_GAIN_DB = 10.0 * math.log10(4.0)
Y_SCALE = 4096.0  # prefilter output and b for a unit symbol
METRIC_SCALE = Y_SCALE**2 / 1024.0
SIGMA2_SCALE = 2.0**24
BOOTSTRAP = 200
WHICH = ("block", "model", "model_soft", "chain")


# STIMULUS
def scene_case(rng, tab, scene, modulation, ebn0, index, offset_hz=0.0):
    tsc = int(rng.integers(P.NUM_TSC))
    if scene == "interferer":
        freq = offset_hz if rng.integers(2) else -offset_hz
        other = int((tsc + 1 + rng.integers(P.NUM_TSC - 1)) % P.NUM_TSC)
        inter = [{"cir_db": 0.0, "angle": -40.0, "tsc": other, "timing": 0.0, "modulation": modulation}]
        return stimulus.make_case(rng, tab, modulation, tsc, "single", "static", ebn0, GC.MAX_ANT, angle=0.0,
                                  timing=float(rng.uniform(-0.13, 0.13)), freq_hz=freq, interferers=inter), "single"
    profile = "single" if scene == "flat" else PROFILES[index % len(PROFILES)]
    freq = 0.0
    if scene == "offset":
        freq = OFFSET_HZ if rng.integers(2) else -OFFSET_HZ
    case = stimulus.make_case(rng, tab, modulation, tsc, profile, "static", ebn0, GC.MAX_ANT,
                              angle=float(rng.uniform(-50.0, 50.0)), timing=float(rng.uniform(-2.0, 2.0)),
                              freq_hz=freq, half_sample=int(rng.integers(2)))
    return case, profile


def back_end(z, c, sigma2, sres, tab, cfg):
    """The model's prefilter, equalizer and demapper on a given z, c and sigma2, as receiver.process runs them."""
    L = tab.num_taps
    t0 = tab.training_start
    n_burst = tab.burst_length
    pre_r = prefilter.design(c, sigma2)
    pre_l = prefilter.design(prefilter.reverse_channel(c), sigma2)
    right_syms = np.arange(t0, n_burst)
    left_syms = np.arange(t0 - 1, -1, -1)
    y_right = prefilter.filter_right(z, pre_r.f, right_syms)
    y_left = prefilter.filter_left(z, pre_l.f, left_syms, L)
    return equalize(y_right, y_left, pre_r.b, pre_l.b, 0.5 * (pre_r.sigma2 + pre_l.sigma2), sres, tab, cfg,
                    extra={"pre_r": pre_r, "pre_l": pre_l})


def equalize(y_right, y_left, b_right, b_left, sigma2_out, sres, tab, cfg, extra=None):
    """Equalizer and demapper of the model on given prefilter outputs (y_right from t0, y_left from t0 - 1 down)."""
    L = tab.num_taps
    t0 = tab.training_start
    n_burst = tab.burst_length
    mod = sres.modulation
    train = combiner.training_points(tab, sres.tsc)
    known_r = [int(train[P.MIDAMBLE_LEN - 1 - k]) for k in range(L)]
    known_l = [int(train[k]) for k in range(L)]
    eq_r = equalizer.ddfse(y_right[P.MIDAMBLE_LEN:], b_right, known_r, mod)
    eq_l = equalizer.ddfse(y_left, b_left, known_l, mod)
    left_syms = np.arange(t0 - 1, -1, -1)
    points = np.full(n_burst, -1, dtype=int)
    points[t0 : t0 + P.MIDAMBLE_LEN] = train
    points[t0 + P.MIDAMBLE_LEN :] = eq_r.decisions
    points[left_syms] = eq_l.decisions
    states = len(equalizer.alphabet(mod))
    metrics = np.zeros((n_burst, states))
    metrics[t0 + P.MIDAMBLE_LEN :] = eq_r.metrics
    metrics[left_syms] = eq_l.metrics
    data = tab.data_indices()
    _, soft_f, codes = receiver.demap.soft_values(metrics[data], tab, mod, sigma2_out, cfg.glob.soft_scale,
                                                    points[data])
    bits = np.concatenate([receiver.demap.point_bits(points[n], tab, mod) for n in data]).astype(int)
    out = {"points": points, "metrics": metrics, "bits": bits, "soft": codes, "soft_f": soft_f,
           "y_right": y_right, "y_left": y_left, "b_right": np.asarray(b_right),
           "b_left": np.asarray(b_left), "sigma2_out": sigma2_out}
    out.update(extra or {})
    return out


def make_case(outdir, scene, modulation, ebn0, bursts, seed, dump, offset_hz):
    rng = np.random.default_rng(seed)
    banks = GC.Banks()
    cfg = P.ReceiverConfig(antennas=GC.MAX_ANT)
    cfg.glob.forget_lambda = SETTINGS[0]
    jobs = []
    truth = []
    stages = []
    draws = 0
    for index in range(bursts):
        profile_of = {}

        def make(tab):
            nonlocal draws
            draws += 1
            case, profile_of["name"] = scene_case(rng, tab, scene, modulation, ebn0, index, offset_hz)
            return case

        job = GC.burst_job(rng, banks, index, 0, SETTINGS[1], SETTINGS, modulation, LEVEL, make,
                           "{} {} {:.1f} dB".format(scene, modulation, ebn0))
        if "comb" not in job:
            raise SystemExit("job {}: the model's combiner did not run".format(index))
        job["carrier"] = index % P.NUM_CARRIERS
        job["frame"] = index
        job["slot"] = 0
        job["buffer"] = 0
        tab, sres, case = job["tables"], job["sres"], job["case"]

        # Model receiver on the same 12-bit window, with its own estimate
        q, _ = stimulus.quantize_iq(case.window.samples, job["level"], GC.IQ_BITS)
        res = receiver.process(q, receiver.job_for_window(case.window), tab, cfg)
        if res.sync.tsc != sres.tsc or res.sync.modulation != sres.modulation or res.sync.mid_start != sres.mid_start:
            raise SystemExit("job {}: the receiver's sync differs from the chain's".format(index))

        # Model back end on exactly the chain's input
        comb = job["comb"]
        chain = back_end(comb.z, comb.c, comb.sigma2, sres, tab, cfg)
        truth.append({
            "profile": profile_of["name"],
            "bits": "".join(str(int(b)) for b in case.burst.bits),
            "model": "".join(str(int(b)) for b in res.hard_bits),
            "chain": "".join(str(int(b)) for b in chain["bits"]),
            "model_soft": [int(v) for v in res.record.soft],
        })
        if dump:
            stages.append({"index": index, "tsc": sres.tsc, "modulation": sres.modulation, "z": comb.z,
                           "c": comb.c, "sigma2": comb.sigma2, "stream": comb.stream, "chain": chain,
                           "receiver_bits": res.hard_bits, "truth": case.burst.bits,
                           "layout": tab.layout if hasattr(tab, "layout") else None})
        jobs.append(job)

    os.makedirs(outdir, exist_ok=True)
    GC.write_case(outdir, "ber", jobs, banks)
    meta = {"scene": scene, "modulation": modulation, "ebn0": ebn0, "bursts": bursts, "seed": seed,
            "offset_hz": offset_hz,
            "draws": draws, "bits_per_burst": len(truth[0]["bits"]), "jobs": truth}
    with open(os.path.join(outdir, "truth.json"), "w") as f:
        json.dump(meta, f)
    if dump:
        with open(os.path.join(outdir, "stages.pkl"), "wb") as f:
            pickle.dump(stages, f)
    print("{} {} {:.1f} dB: {} bursts from {} windows, seed {}".format(scene, modulation, ebn0, bursts, draws, seed))


# RECORDS
def read_records(casedir):
    """Soft values of every record, by job."""
    out = {}
    path = os.path.join(casedir, "records.txt")
    if not os.path.exists(path):
        return out
    with open(path) as f:
        for line in f:
            parts = line.split()
            if len(parts) < 5:
                continue
            words = [int(w, 16) for w in parts[1:]]
            raw = b"".join(w.to_bytes(16, "little") for w in words)
            count = int.from_bytes(raw[48:50], "little")
            soft = np.frombuffer(raw[64 : 64 + count], dtype=np.int8).astype(int)
            out[int(parts[0])] = soft
    return out


def bits_of(text):
    return np.frombuffer(text.encode(), dtype=np.uint8) - ord("0")


class Point:
    def __init__(self, casedir):
        with open(os.path.join(casedir, "truth.json")) as f:
            meta = json.load(f)
        self.casedir = casedir
        self.scene = meta["scene"]
        self.modulation = meta["modulation"]
        self.ebn0 = float(meta["ebn0"])
        self.draws = meta["draws"]
        records = read_records(casedir)
        jobs = meta["jobs"]
        self.bursts = len(jobs)
        self.missing = sum(1 for j in range(len(jobs)) if j not in records)
        block, model, model_soft, chain, zeros = [], [], [], [], 0
        for j, job in enumerate(jobs):
            truth = bits_of(job["bits"])
            model.append(int(np.sum(bits_of(job["model"]) != truth)))
            model_soft.append(int(np.sum((np.array(job["model_soft"]) < 0).astype(int) != truth)))
            chain.append(int(np.sum(bits_of(job["chain"]) != truth)))
            soft = records.get(j)
            if soft is None or len(soft) != len(truth):
                block.append(len(truth) // 2)
                continue
            zeros += int(np.sum(soft == 0))
            block.append(int(np.sum((soft < 0).astype(int) != truth)))
        self.bits_per_burst = len(bits_of(jobs[0]["bits"]))
        self.block = np.array(block)
        self.model = np.array(model)
        self.model_soft = np.array(model_soft)
        self.chain = np.array(chain)
        self.zeros = zeros

    @property
    def bits(self):
        return self.bursts * self.bits_per_burst

    def merge(self, other):
        self.bursts += other.bursts
        self.missing += other.missing
        self.draws += other.draws
        self.zeros += other.zeros
        for which in WHICH:
            setattr(self, which, np.concatenate([getattr(self, which), getattr(other, which)]))

    def ber(self, which, pick=None):
        errors = getattr(self, which)
        if pick is not None:
            errors = errors[pick]
        return float(np.sum(errors)) / (len(errors) * self.bits_per_burst)


def crossing(ebn0, ber, target=TARGET):
    """Eb/N0 at which BER falls through the target, by linear interpolation of log BER."""
    for k in range(len(ebn0) - 1):
        if ber[k] >= target > ber[k + 1]:
            if ber[k + 1] <= 0.0:
                return None, k
            a, b = math.log10(ber[k]), math.log10(ber[k + 1])
            return ebn0[k] + (math.log10(target) - a) / (b - a) * (ebn0[k + 1] - ebn0[k]), k
    return None, None


def theory_crossing(target=TARGET):
    lo, hi = -5.0, 15.0
    for _ in range(50):
        mid = 0.5 * (lo + hi)
        if measure.ber_8psk_awgn(mid + ARRAY_GAIN_DB) > target:
            lo = mid
        else:
            hi = mid
    return 0.5 * (lo + hi)


def fmt_ber(x):
    return "{:.2e}".format(x) if x > 0 else "0"


def fmt_db(x):
    return "{:.2f}".format(x) if x is not None else "-"


def score(summary, casedirs):
    points = []
    failed = []
    for d in casedirs:
        if not os.path.exists(os.path.join(d, "truth.json")):
            failed.append("{}: no case".format(d))
            continue
        p = Point(d)
        same = [q for q in points if (q.scene, q.modulation, q.ebn0) == (p.scene, p.modulation, p.ebn0)]
        if same:
            same[0].merge(p)
        else:
            points.append(p)
    lines = []

    def say(text=""):
        print(text)
        lines.append(text)

    for p in points:
        if p.missing:
            failed.append("{}: {} of {} records missing".format(p.casedir, p.missing, p.bursts))

    groups = {}
    for p in points:
        groups.setdefault((p.scene, p.modulation), []).append(p)
    rng = np.random.default_rng(1)
    for (scene, modulation), group in sorted(groups.items()):
        group.sort(key=lambda p: p.ebn0)
        flat = scene == "flat"
        say("{} {}".format(scene, modulation))
        head = "  Eb/N0  bursts      bits  block err  block BER  model err  model BER  model soft BER  chain BER  windows"
        if flat:
            head += "  theory+6dB"
        say(head)
        for p in group:
            row = "  {:5.1f}  {:6d}  {:8d}  {:9d}  {:>9s}  {:9d}  {:>9s}  {:>14s}  {:>9s}  {:7d}".format(
                p.ebn0, p.bursts, p.bits, int(np.sum(p.block)), fmt_ber(p.ber("block")), int(np.sum(p.model)),
                fmt_ber(p.ber("model")), fmt_ber(p.ber("model_soft")), fmt_ber(p.ber("chain")), p.draws)
            if flat:
                row += "  {:>10s}".format(fmt_ber(measure.ber_8psk_awgn(p.ebn0 + ARRAY_GAIN_DB)))
            say(row)
        if scene == "offset":
            say("")
            continue
        ebn0 = [p.ebn0 for p in group]
        at = {}
        for which in WHICH:
            at[which], k = crossing(ebn0, [p.ber(which) for p in group])
            if k is None:
                failed.append("{} {}: {} BER does not cross {:.0e}".format(scene, modulation, which, TARGET))
            elif which in ("block", "model"):
                for p in group[k : k + 2]:
                    if int(np.sum(getattr(p, which))) < MIN_ERRORS:
                        failed.append("{} {} {:.1f} dB: {} {} errors, below {}".format(
                            scene, modulation, p.ebn0, which, int(np.sum(getattr(p, which))), MIN_ERRORS))
        say("  Eb/N0 at {:.0e}: block {} dB, model {} dB, model soft {} dB, chain model {} dB".format(
            TARGET, fmt_db(at["block"]), fmt_db(at["model"]), fmt_db(at["model_soft"]), fmt_db(at["chain"])))

        # Block and model run on the same bursts, so the gap is resampled by burst.
        for reference, text in (("model", "model decisions"), ("model_soft", "model soft signs")):
            if at["block"] is None or at[reference] is None:
                continue
            gaps = []
            for _ in range(BOOTSTRAP):
                picks = [rng.integers(0, p.bursts, p.bursts) for p in group]
                b, _ = crossing(ebn0, [p.ber("block", s) for p, s in zip(group, picks)])
                m, _ = crossing(ebn0, [p.ber(reference, s) for p, s in zip(group, picks)])
                if b is not None and m is not None:
                    gaps.append(b - m)
            spread = float(np.std(gaps)) if len(gaps) > BOOTSTRAP // 2 else None
            gap = at["block"] - at[reference]
            verdict = "met" if gap <= GAP_TARGET_DB else "MISSED"
            say("  gap block - {} {:+.2f} dB (bootstrap std {} dB), target {:.1f} dB: {}".format(
                text, gap, fmt_db(spread), GAP_TARGET_DB, verdict))
        if flat:
            theory = theory_crossing()
            say("  8PSK AWGN theory with {:.2f} dB array gain reaches {:.0e} at {:.2f} dB".format(
                ARRAY_GAIN_DB, TARGET, theory))
            if at["block"] is not None:
                say("  block - theory {:+.2f} dB, model - theory {} dB".format(
                    at["block"] - theory, fmt_db(None if at["model"] is None else at["model"] - theory)))
        zeros = sum(p.zeros for p in group)
        if zeros:
            say("  {} soft values of 0 taken as bit 0".format(zeros))
        say("")

    for text in failed:
        say("FAILED: " + text)
    if summary != "-":
        with open(summary, "w") as f:
            f.write("\n".join(lines) + "\n")
    return 1 if failed else 0


# STAGES
def read_stages(casedir, name="stages.txt"):
    out = {}
    with open(os.path.join(casedir, name)) as f:
        for line in f:
            parts = line.split()
            kind, job = parts[0], int(parts[1])
            entry = out.setdefault(job, {"z": {}, "y": {}, "d": {}})
            if kind in ("w", "j", "h"):
                continue
            v = [int(x) for x in parts[2:]]
            if kind == "z":
                entry["z"][v[0]] = complex(v[1], v[2])
            elif kind == "y":
                entry["y"][v[0]] = complex(v[1], v[2])
            elif kind == "c":
                entry["sigma2"] = v[0]
                entry["stream"] = v[1]
                entry["c"] = np.array([complex(v[2 + 2 * k], v[3 + 2 * k]) for k in range(GC.MAX_TAPS)])
            elif kind == "b":
                entry["sigma2_out"] = v[0]
                t = [complex(v[1 + 2 * k], v[2 + 2 * k]) for k in range(2 * GC.MAX_TAPS)]
                entry["b_right"] = np.array(t[: GC.MAX_TAPS])
                entry["b_left"] = np.array(t[GC.MAX_TAPS :])
            elif kind == "s":
                entry["sigma2_eq"] = v[0]
            elif kind == "d":
                entry["d"][v[0]] = (v[1], v[2], np.array(v[3:]))
    return out


def rtl_points(entry, modulation, n_burst):
    points = np.full(n_burst, -1, dtype=int)
    for n, (decision, _, _) in entry["d"].items():
        if n < n_burst:
            points[n] = (4 * (decision & 1)) if modulation == GMSK else decision
    return points


def stages(casedir):
    with open(os.path.join(casedir, "stages.pkl"), "rb") as f:
        model = pickle.load(f)
    with open(os.path.join(casedir, "truth.json")) as f:
        meta = json.load(f)
    rtl = read_stages(casedir)
    records = read_records(casedir)
    banks = GC.Banks()
    tab = banks.tables(0, SETTINGS[1])
    cfg = P.ReceiverConfig(antennas=GC.MAX_ANT)
    cfg.glob.forget_lambda = SETTINGS[0]
    L = tab.num_taps
    t0 = tab.training_start
    n_burst = tab.burst_length
    data = tab.data_indices()
    m = t0 + P.MIDAMBLE_LEN // 2

    print("job  block model chain |   z dev    c dev | model on RTL z: err |   b dev    y dev | model on RTL y: err "
          "| first decision apart  | soft apart")
    worst = {"z": 0.0, "c": 0.0, "b": 0.0, "y": 0.0}
    totals = {"block": 0, "model": 0, "chain": 0, "on_z": 0, "on_y": 0}
    for s in model:
        j = s["index"]
        e = rtl.get(j)
        job = meta["jobs"][j]
        truth = bits_of(job["bits"])
        if e is None or "c" not in e or j not in records:
            print("{:3d}  no RTL output".format(j))
            continue
        sres = type("S", (), {"tsc": s["tsc"], "modulation": s["modulation"]})
        ch = s["chain"]
        sigma2 = s["sigma2"]

        # Combiner: z and c against the model's combine on the same input
        z_rtl = np.zeros(GC.ZLEN, dtype=complex)
        for a, v in e["z"].items():
            z_rtl[a] = v
        written = sorted(e["z"])
        z_model = np.zeros(GC.ZLEN, dtype=complex)
        z_model[: len(s["z"])] = s["z"]
        dz = np.mean(np.abs(z_rtl[written] - z_model[written]) ** 2) / max(sigma2, 1e-30)
        c_model = np.zeros(GC.MAX_TAPS, dtype=complex)
        c_model[: len(s["c"])] = s["c"]
        dc = np.sum(np.abs(e["c"] - c_model) ** 2) / max(sigma2, 1e-30)
        on_z = back_end(z_rtl, e["c"][:L], max(float(e["sigma2"]), 1.0), sres, tab, cfg)
        err_on_z = int(np.sum(on_z["bits"] != truth))

        # Prefilter: b and y' against the model's design on the model's z and c
        b_model = np.concatenate([ch["b_right"], ch["b_left"]])
        b_rtl = np.concatenate([e["b_right"][:L], e["b_left"][:L]]) / Y_SCALE
        db_ = np.sum(np.abs(b_rtl - b_model) ** 2) / max(np.abs(ch["b_right"][0]) ** 2, 1e-30)
        y_rtl = np.zeros(n_burst, dtype=complex)
        for a, v in e["y"].items():
            n = a - GC.ZPAD
            if 0 <= n < n_burst:
                y_rtl[n] = v / Y_SCALE
        y_model = np.zeros(n_burst, dtype=complex)
        y_model[t0:] = ch["y_right"]
        y_model[np.arange(t0 - 1, -1, -1)] = ch["y_left"]
        y_mid_left = prefilter.filter_left(z_model, ch["pre_l"].f, np.arange(t0, m), L)
        y_model[t0:m] = y_mid_left
        dy = np.mean(np.abs(y_rtl - y_model) ** 2) / max(ch["sigma2_out"], 1e-30)

        # Equalizer on the RTL's own y' and b
        y_r = y_rtl[t0:].copy()
        y_l = y_rtl[np.arange(t0 - 1, -1, -1)]
        on_y = equalize(y_r, y_l, e["b_right"][:L] / Y_SCALE, e["b_left"][:L] / Y_SCALE,
                        e["sigma2_out"] / SIGMA2_SCALE, sres, tab, cfg)
        err_on_y = int(np.sum(on_y["bits"] != truth))

        # Decisions and soft values
        points = rtl_points(e, s["modulation"], n_burst)
        apart = [n for n in data if points[n] != ch["points"][n]]
        first = "-"
        if apart:
            n = min(apart, key=lambda n: abs(n - m))
            first = "sym {} ({} apart)".format(n, len(apart))
        soft = records[j]
        soft_apart = int(np.sum(np.sign(soft) != np.sign(ch["soft"])))
        block_err = int(np.sum((soft < 0).astype(int) != truth))
        model_err = int(np.sum(bits_of(job["model"]) != truth))
        chain_err = int(np.sum(bits_of(job["chain"]) != truth))
        totals["block"] += block_err
        totals["model"] += model_err
        totals["chain"] += chain_err
        totals["on_z"] += err_on_z
        totals["on_y"] += err_on_y
        for key, value in (("z", dz), ("c", dc), ("b", db_), ("y", dy)):
            worst[key] = max(worst[key], float(value))
        print("{:3d}  {:5d} {:5d} {:5d} | {:8.1e} {:8.1e} | {:19d} | {:8.1e} {:8.1e} | {:19d} | {:21s} | {:d}".format(
            j, block_err, model_err, chain_err, dz, dc, err_on_z, db_, dy, err_on_y, first, soft_apart))
    print("totals: block {block}, model receiver {model}, model back end on the chain's input {chain}, "
          "model back end on RTL z and c {on_z}, model equalizer on RTL y' and b {on_y}".format(**totals))
    print("largest deviations (relative to the model's sigma2, sigma2' or b0^2): z {z:.2e}, c {c:.2e}, "
          "b {b:.2e}, y' {y:.2e}".format(**worst))
    return 0


# TAP IN THE MON4 CORE
def field(value, low, width, signed=True):
    v = (value >> low) & ((1 << width) - 1)
    return v - (1 << width) if signed and v >> (width - 1) else v


def chan_codes(value):
    """chan_result_t from its packed hex image."""
    low = 64
    cov = np.zeros(GC.COV_ENTRIES, dtype=complex)
    for e in range(GC.COV_ENTRIES):
        cov[e] = field(value, low + 32 * e, 16) + 1j * field(value, low + 32 * e + 16, 16)
    low += 32 * GC.COV_ENTRIES + 32 * GC.STREAMS
    h = np.zeros((GC.STREAMS, GC.MAX_TAPS), dtype=complex)
    for st in range(GC.STREAMS):
        for k in range(GC.MAX_TAPS):
            at = low + 32 * (GC.MAX_TAPS * st + k)
            h[st, k] = field(value, at, 16) + 1j * field(value, at + 16, 16)
    return {"h": h, "cov": cov}


def expected_truth(casedir):
    """Truth bits of every record in the top-level case, by carrier, frame and slot."""
    out = {}
    path = os.path.join(casedir, "seg0_expected.txt")
    if not os.path.exists(path):
        return out
    lines = open(path).read().split("\n")
    for i, line in enumerate(lines):
        f = line.split()
        if f and f[0] == "R" and i + 3 < len(lines):
            truth = lines[i + 3].strip()
            if set(truth) <= {"0", "1"} and truth:
                out[(int(f[2]), int(f[3]), int(f[4]))] = (bits_of(truth), bits_of(lines[i + 2].strip())
                                                          if set(lines[i + 2].strip()) <= {"0", "1"} else None)
    return out


def tap(casedir):
    loads = {}
    with open(os.path.join(casedir, "tap.txt")) as f:
        for line in f:
            parts = line.split()
            if parts[0] == "w":
                j, addr = int(parts[1]), int(parts[2])
                v = [int(x) for x in parts[3:]]
                entry = loads.setdefault(j, {"buf": np.zeros((GC.MAX_ANT, 2, GC.ZLEN), dtype=complex)})
                for a in range(GC.MAX_ANT):
                    entry["buf"][a, addr >> 8, addr & 0xFF] = v[2 * a] + 1j * v[2 * a + 1]
            elif parts[0] == "j":
                entry = loads.setdefault(int(parts[1]), {"buf": np.zeros((GC.MAX_ANT, 2, GC.ZLEN), dtype=complex)})
                entry["job"] = [int(x) for x in parts[2:]]
            elif parts[0] == "h":
                loads[int(parts[1])]["chan"] = chan_codes(int(parts[2], 16))
    rtl = read_stages_from(os.path.join(casedir, "tap.txt"))
    truths = expected_truth(casedir)
    banks = GC.Banks()
    cfg = P.ReceiverConfig(antennas=GC.MAX_ANT)
    burst_jobs = [j for j in sorted(loads) if "job" in loads[j] and loads[j]["job"][3] == 0]
    print("job carrier frame slot mod | RTL err model err | z dev    c dev    | model on RTL z err | b dev    y dev    "
          "| model on RTL y err | decisions apart | slicer margin")
    for n, j in enumerate(burst_jobs):
        carrier, frame, slot, _, modulation, tsc, mid_start, bank, num_taps = loads[j]["job"]
        taps = GC.MAX_TAPS if num_taps == 0 else num_taps
        # The top-level case loads the model's default tables into both banks.
        tab = banks.tables(0, taps)
        mod = PSK8 if modulation else GMSK
        sres = SimpleNamespace(tsc=tsc, modulation=mod, mid_start=mid_start)
        where = np.full((2, GC.ZLEN), -1, dtype=int)
        for p in range(2):
            w = mid_start - 2 * (taps - 1) + 2 * (np.arange(GC.ZLEN) - GC.ZPAD - tab.training_start) + p
            ok = (w >= 0) & (w < GC.WINDOW)
            where[p, ok] = w[ok]
        codes = loads[j]["chan"]
        cov = np.zeros((GC.STREAMS, GC.STREAMS), dtype=complex)
        for a in range(GC.STREAMS):
            for b in range(a, GC.STREAMS):
                cov[a, b] = codes["cov"][GC.cov_index(a, b)] * 256.0
                cov[b, a] = np.conj(cov[a, b])
        chq = SimpleNamespace(h=codes["h"][:, :taps].copy(), covariance=cov)
        with GC.SliceRecorder() as slicer:
            comb = combiner.combine(GC.model_window(loads[j]["buf"], where, mod), sres, chq, tab, cfg)
        model = back_end(comb.z, comb.c, comb.sigma2, sres, tab, cfg)
        # Load, combiner and prefilter jobs count no-burst jobs too, the equalizer's symbols do not.
        e = dict(rtl.get(j, {}))
        e["d"] = rtl.get(n, {}).get("d", {})
        if "c" not in e:
            print("{:3d} no stage output".format(j))
            continue
        row = compare(e, comb, model, sres, tab, cfg)
        truth = truths.get((carrier, frame, slot), (None, None))[0]
        rtl_err = model_err = -1
        if truth is not None and len(truth) == len(model["bits"]):
            rtl_err = int(np.sum(row["rtl_bits"] != truth))
            model_err = int(np.sum(model["bits"] != truth))
        print("{:3d} {:7d} {:5d} {:4d} {:4s} | {:7d} {:9d} | {:8.1e} {:8.1e} | {:18d} | {:8.1e} {:8.1e} | {:18d} | {:15s} | {:.3f}".format(
            j, carrier, frame, slot, mod, rtl_err, model_err, row["z"], row["c"],
            int(np.sum(row["on_z"] != truth)) if truth is not None else -1, row["b"], row["y"],
            int(np.sum(row["on_y"] != truth)) if truth is not None else -1, row["first"], slicer.smallest))
    return 0


def compare(e, comb, model, sres, tab, cfg):
    """RTL stage outputs against the model's, each stage on the same input as the RTL's stage before it."""
    L = tab.num_taps
    t0 = tab.training_start
    n_burst = tab.burst_length
    m = t0 + P.MIDAMBLE_LEN // 2
    sigma2 = comb.sigma2
    z_rtl = np.zeros(GC.ZLEN, dtype=complex)
    for a, v in e["z"].items():
        z_rtl[a] = v
    written = sorted(e["z"])
    z_model = np.zeros(GC.ZLEN, dtype=complex)
    z_model[: len(comb.z)] = comb.z
    c_model = np.zeros(GC.MAX_TAPS, dtype=complex)
    c_model[: len(comb.c)] = comb.c
    row = {"z": np.mean(np.abs(z_rtl[written] - z_model[written]) ** 2) / max(sigma2, 1e-30),
           "c": np.sum(np.abs(e["c"] - c_model) ** 2) / max(sigma2, 1e-30)}
    row["on_z"] = back_end(z_rtl, e["c"][:L], max(float(e["sigma2"]), 1.0), sres, tab, cfg)["bits"]
    b_model = np.concatenate([model["b_right"], model["b_left"]])
    b_rtl = np.concatenate([e["b_right"][:L], e["b_left"][:L]]) / Y_SCALE
    row["b"] = np.sum(np.abs(b_rtl - b_model) ** 2) / max(np.abs(model["b_right"][0]) ** 2, 1e-30)
    y_rtl = np.zeros(n_burst, dtype=complex)
    for a, v in e["y"].items():
        if 0 <= a - GC.ZPAD < n_burst:
            y_rtl[a - GC.ZPAD] = v / Y_SCALE
    y_model = np.zeros(n_burst, dtype=complex)
    y_model[t0:] = model["y_right"]
    y_model[np.arange(t0 - 1, -1, -1)] = model["y_left"]
    y_model[t0:m] = prefilter.filter_left(z_model, model["pre_l"].f, np.arange(t0, m), L)
    row["y"] = np.mean(np.abs(y_rtl - y_model) ** 2) / max(model["sigma2_out"], 1e-30)
    row["on_y"] = equalize(y_rtl[t0:].copy(), y_rtl[np.arange(t0 - 1, -1, -1)], e["b_right"][:L] / Y_SCALE,
                           e["b_left"][:L] / Y_SCALE, e["sigma2_out"] / SIGMA2_SCALE, sres, tab, cfg)["bits"]
    points = rtl_points(e, sres.modulation, n_burst)
    data = tab.data_indices()
    apart = [n for n in data if points[n] != model["points"][n]]
    row["first"] = "-" if not apart else "{} from sym {}".format(len(apart), min(apart, key=lambda n: abs(n - m)))
    row["rtl_bits"] = np.concatenate([receiver.demap.point_bits(points[n], tab, sres.modulation)
                                      for n in data]).astype(int) if min(points[data]) >= 0 else np.zeros(0)
    return row


def read_stages_from(path):
    return read_stages(os.path.dirname(path), os.path.basename(path))


def main():
    if len(sys.argv) < 3:
        raise SystemExit(__doc__)
    command = sys.argv[1]
    if command == "case" and len(sys.argv) >= 8:
        outdir, scene, modulation = sys.argv[2], sys.argv[3], sys.argv[4]
        if scene not in ("multipath", "flat", "offset", "interferer") or modulation not in (GMSK, PSK8):
            raise SystemExit(__doc__)
        options = sys.argv[8:]
        offset = [float(o.split("=")[1]) for o in options if o.startswith("offset=")]
        make_case(outdir, scene, modulation, float(sys.argv[5]), int(sys.argv[6]), int(sys.argv[7]),
                  "dump" in options, offset[0] if offset else 0.0)
        return 0
    if command == "score":
        return score(sys.argv[2], sys.argv[3:])
    if command == "stages":
        return stages(sys.argv[2])
    if command == "tap":
        return tap(sys.argv[2])
    raise SystemExit(__doc__)


if __name__ == "__main__":
    sys.exit(main())
