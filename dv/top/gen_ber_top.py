#!/usr/bin/env python3
"""Raw BER of the MON4 top level against the double-precision model.

usage: gen_ber_top.py case OUTDIR SEED FRAMES CARRIERS [--ebn0 GMSK 8PSK] [--preset] [--hold]
                      [--skip-model | --model-only]
       gen_ber_top.py sweep OUTDIR SEED FRAMES CARRIERS STEP... [--ebn0 GMSK 8PSK] [--preset] [--hold]
       gen_ber_top.py score [--paired P] [--slope GMSK 8PSK] [--truncated] CASEDIR...
"""

import argparse
import json
import math
import os
import sys

import numpy as np

import gen_mon4 as G4
import top_model as M
from pyrmodel import hexio, stimulus, toplevel
from pyrmodel import params as P
from pyrmodel.tables import Tables

GMSK = stimulus.GMSK
PSK8 = stimulus.PSK8
MODULATIONS = (GMSK, PSK8)
PROFILES = ("single", "two_path", "urban6", "weak_lead")
OFFSET_HZ = 1000.0
TARGET = 1e-2
GAP_TARGET_DB = 0.3

# Operating points of make ber-top, Eb/N0 per antenna, where the model's settled BER crosses 1e-2.
# Below 1e-2 the 8PSK slope flattens, because sync takes about 1 % of the bursts for another
# TSC or for GMSK at any Eb/N0.
EBN0_AT_TARGET = {GMSK: 5.0, PSK8: 12.5}

# The slope is taken between two model runs this far either side of the operating point.
SLOPE_STEP_DB = 0.5

# Records of a carrier's first slots are counted apart, because its frequency loop
# is still pulling in from SET_NCO 0 to the offset.
PULL_IN_SLOTS = 96

# Loop settings of every carrier: the acquisition gear for the first estimates, then
# the tracking gains, as the carrier recovery note recommends.
LOOP = dict(kp=6, ki=13, acq_kp=2, acq_count=16)

# Carriers sit 10 dB below the other top-level cases, because 32 carriers at -30 dBFS,
# 8PSK raised for its Eb/N0, clip the 16-bit input on a few samples in a thousand.
LEVEL_DB = -40.0

RING_LOG2_SLOTS = 8
BOOTSTRAP = 1000


# SCENE
def ber_case(seed, frames, carriers, ebn0, preset=False, hold=False):
    """Carriers on every other bin, alternately at +1 kHz and -1 kHz, with SET_NCO 0 or,
    with preset, the offset. GMSK and 8PSK alternate by slot, each at its own Eb/N0, so
    the AGC sees a steady level on every slot. The timing loop is off because the
    profiles move the strongest lag from burst to burst."""
    rng = np.random.default_rng(seed)
    bins = G4.sparse_bins(rng, carriers)
    boost = ebn0[PSK8] - ebn0[GMSK] + 10.0 * math.log10(3.0)
    plans = []
    for k in range(carriers):
        slots = {}
        for f in range(int(math.ceil(frames)) + 1):
            for s in range(P.SLOTS_PER_FRAME):
                mod = GMSK if (s + k) % 2 == 0 else PSK8
                level = LEVEL_DB + (boost if mod == PSK8 else 0.0)
                # The profile steps every second slot, so that both modulations meet every profile.
                profile = PROFILES[((s + k) // 2 + f) % len(PROFILES)]
                slots[(f, s)] = stimulus.SlotPlan(mod, int(rng.integers(P.NUM_TSC)), level, profile, "static",
                                                  angle=float(rng.uniform(-50.0, 50.0)),
                                                  timing=float(rng.uniform(-2.0, 2.0)))
        offset = 128 + (k * P.QSYM_PER_SLOT) // carriers
        hz = OFFSET_HZ if k % 2 == 0 else -OFFSET_HZ
        gains = dict(kp=0, ki=0) if hold else dict(kp=LOOP["kp"], ki=LOOP["ki"])
        carrier = G4.spec(k, bins[k], offset, slots, ring=k % 4, freq_hz=hz, nco_hz=hz if preset else 0.0,
                          frame_number=int(rng.integers(1 << 22)), **gains)
        if not hold:
            carrier.config.loop_acq_kp_shift = LOOP["acq_kp"]
            carrier.config.loop_acq_count = LOOP["acq_count"]
        plans.append((k, carrier))
    rings = [G4.Ring(0x0000_0000_C000_0000 + (r << 24), RING_LOG2_SLOTS) for r in range(4)]
    glob = P.GlobalConfig(timing_gain_shift=15)
    return G4.Mon4Case("ber", seed + 1, G4.table_of(plans), [M.Segment(frames)], rings, ebn0=ebn0[GMSK],
                       level=LEVEL_DB, glob=glob, zero_errors=False)


def streams(case):
    """The antenna words of the case's first segment, drawn exactly as gen_mon4 draws them."""
    return noise_levels([case])[0]


def noise_levels(cases):
    """Antenna words of cases with the same bursts and their own noise levels, each as streams()
    gives it. wideband_streams draws the noise after every burst, so the bursts and the unit
    noise are drawn once and the noise is scaled as complex_noise scales it."""
    rng = np.random.default_rng(cases[0].seed)
    plans = [s.plan if s else None for s in cases[0].carriers]
    fed = M.samples_for(cases[0].segments[0].frames)
    for case in cases[1:]:
        assert case.seed == cases[0].seed and [s.plan if s else None for s in case.carriers] == plans
    signal, truths = stimulus.wideband_streams(plans, fed + M.TAIL_SAMPLES, rng, G4.ANTENNAS,
                                               toplevel.frontend_latency(M.RESAMPLER_START), None, tables=Tables())
    unit = rng.normal(size=signal.shape) + 1j * rng.normal(size=signal.shape)
    out = []
    for case in cases:
        variance = (32768.0**2) * 10.0 ** (M.noise_dbfs(case) / 10.0)
        x = signal + unit * math.sqrt(variance / 2.0)
        i_words, q_words, clips = stimulus.to_input_words(x)
        if clips:
            raise SystemExit(f"{clips} input samples clip")
        out.append((i_words + 1j * q_words, truths, fed))
    return out


def double_model(words, case):
    """The model's double-precision path: float bank with the unquantized prototype, AGC,
    NCO and resampler in floating point, and the back end as receiver.process runs it."""
    configs = [s.config if s else None for s in case.carriers]
    cfg = P.ReceiverConfig(antennas=G4.ANTENNAS, combiner="rls", glob=case.glob)
    saved = toplevel.CarrierChain
    toplevel.CarrierChain = M.TracingChain
    try:
        return toplevel.run(words, configs, cfg, Tables(), prototype=None, integer_bank=False)
    finally:
        toplevel.CarrierChain = saved


def model_bursts(result, truths, fed):
    """Slot count, window close, modulation, soft-sign errors, NCO word and sent bits of
    every record, by (carrier, frame, slot)."""
    truth_of = {(t.carrier, t.frame, t.slot): t for t in truths}
    out = {}
    for job in result.jobs:
        if job.desc.close_sample >= fed:
            continue
        rec = job.result.record
        truth = truth_of.get((job.carrier, job.slot.frame, job.slot.slot))
        if truth is None or truth.plan.empty:
            continue
        sent = truth.emitters[0].burst
        errors = sign_errors(rec.soft, sent.bits)
        out[(job.carrier, rec.frame, rec.slot)] = dict(g=job.slot.g, close=int(job.desc.close_sample),
                                                      modulation=sent.modulation, errors=errors,
                                                      bits=len(sent.bits), nco=int(rec.nco_freq),
                                                      truth=M.bit_string(sent.bits))
    return out


def sign_errors(soft, bits):
    """Soft-sign errors, a 0 counting as one. A record with a different number of bits
    than were sent (the other modulation) counts half its bits wrong."""
    soft = np.asarray(soft, dtype=int)
    bits = np.asarray(bits, dtype=int)
    if len(soft) != len(bits):
        return len(bits) // 2
    return int(np.count_nonzero((soft == 0) | ((soft < 0).astype(int) != bits)))


# CASE FILES
def make_case(args):
    ebn0 = dict(EBN0_AT_TARGET)
    if args.ebn0:
        ebn0 = {GMSK: args.ebn0[0], PSK8: args.ebn0[1]}
    case = ber_case(args.seed, args.frames, args.carriers, ebn0, args.preset, args.hold)
    os.makedirs(args.outdir, exist_ok=True)
    if not args.model_only:
        G4.generate(case, args.outdir)
    if args.skip_model:
        return
    steps = (-SLOPE_STEP_DB, 0.0, SLOPE_STEP_DB)
    shifted = {step: ber_case(args.seed, args.frames, args.carriers, {m: v + step for m, v in ebn0.items()},
                              args.preset, args.hold) if step else case for step in steps}
    together = [step for step in steps if same_bursts(shifted[step], case)]
    drawn = dict(zip(together, noise_levels([shifted[step] for step in together])))
    words, truths, fed = drawn[0.0]
    if os.path.exists(os.path.join(args.outdir, "seg0_ant.hex")):
        check_words(os.path.join(args.outdir, "seg0_ant.hex"), words, fed)

    points = {}
    for step in steps:
        w, t, _ = drawn[step] if step in drawn else streams(shifted[step])
        points[step] = model_bursts(double_model(w, shifted[step]), t, fed)
        print(f"model at {step:+.1f} dB: " + summary(points[step]))
    meta = dict(seed=args.seed, frames=args.frames, carriers=args.carriers, fed=fed, ebn0=ebn0, preset=args.preset,
                hold=args.hold, slope_step=SLOPE_STEP_DB, pull_in=PULL_IN_SLOTS, loop=LOOP,
                model={str(step): {"|".join(map(str, key)): v for key, v in bursts.items()}
                       for step, bursts in points.items()})
    with open(os.path.join(args.outdir, "ber_model.json"), "w") as f:
        json.dump(meta, f)


def same_bursts(one, other):
    """Two cases whose streams differ only in noise level, so noise_levels can draw them together."""
    plans = [[s.plan if s else None for s in c.carriers] for c in (one, other)]
    return one.seed == other.seed and plans[0] == plans[1]


def check_words(path, words, fed):
    with open(path) as f:
        got = [line.split() for line in f]
    for n in range(0, fed, 97):
        want = [f"{hexio.pack_iq(int(words[a, n].real), int(words[a, n].imag), P.IN_IQ_BITS):08x}"
                for a in range(G4.ANTENNAS)]
        if got[n] != want:
            raise SystemExit(f"{path}: sample {n} differs from the model's streams")


def settled(bursts, pull_in=None):
    pull_in = PULL_IN_SLOTS if pull_in is None else pull_in
    first = {}
    for (carrier, _, _), b in bursts.items():
        first[carrier] = min(first.get(carrier, b["g"]), b["g"])
    return {key: b["g"] - first[key[0]] >= pull_in for key, b in bursts.items()}


def summary(bursts):
    parts = []
    late = settled(bursts)
    for mod in MODULATIONS:
        for after in (False, True):
            chosen = [b for key, b in bursts.items() if b["modulation"] == mod and late[key] == after]
            errors = sum(b["errors"] for b in chosen)
            bits = sum(b["bits"] for b in chosen)
            parts.append(f"{mod} {'settled' if after else 'pull-in'} {errors}/{bits} ({errors / max(bits, 1):.2e})")
    return ", ".join(parts)


# SWEEP
def sweep(args):
    """Model BER of both modulations over a set of Eb/N0 shifts, to place the operating point."""
    base = {GMSK: args.ebn0[0], PSK8: args.ebn0[1]} if args.ebn0 else EBN0_AT_TARGET
    cases = [ber_case(args.seed, args.frames, args.carriers, {m: v + step for m, v in base.items()}, args.preset,
                      args.hold) for step in args.steps]
    together = [k for k, c in enumerate(cases) if same_bursts(c, cases[0])]
    drawn = dict(zip(together, noise_levels([cases[k] for k in together])))
    for k, step in enumerate(args.steps):
        ebn0 = {m: v + step for m, v in base.items()}
        words, truths, fed = drawn[k] if k in drawn else streams(cases[k])
        bursts = model_bursts(double_model(words, cases[k]), truths, fed)
        print(f"GMSK {ebn0[GMSK]:.2f} dB, 8PSK {ebn0[PSK8]:.2f} dB: " + summary(bursts), flush=True)


# SCORE
HEADER_BYTES = 64


def read_block(path):
    """Soft values of every record the testbench read, by (carrier, frame, slot)."""
    out = {}
    with open(path) as f:
        for line in f:
            parts = line.split()
            if len(parts) < 1 + HEADER_BYTES:
                continue
            raw = bytes(int(v, 16) for v in parts[1:])
            carrier = raw[3]
            frame = int.from_bytes(raw[4:8], "little")
            count = int.from_bytes(raw[48:50], "little")
            soft = np.frombuffer(raw[HEADER_BYTES : HEADER_BYTES + count], dtype=np.int8).astype(int)
            out[(carrier, frame, raw[8])] = dict(soft=soft)
    return out


class Bursts:
    """Errors of the block and of the model at the three Eb/N0, burst by burst."""

    def __init__(self):
        self.rows = []  # modulation, settled, carrier, bits, block, model, model at -step and +step
        self.missing = []
        self.step = None
        self.ebn0 = None

    def add_case(self, casedir, truncated=False):
        with open(os.path.join(casedir, "ber_model.json")) as f:
            meta = json.load(f)
        self.step = meta["slope_step"]
        self.ebn0 = meta["ebn0"]
        model = {float(step): bursts for step, bursts in meta["model"].items()}
        block = read_block(os.path.join(casedir, "records.txt"))
        centre = model[0.0]
        late = settled({tuple(int(v) for v in key.split("|")): b for key, b in centre.items()}, meta.get("pull_in"))
        if meta.get("preset"):
            late = {key: True for key in late}
        end = meta["fed"] - M.END_MARGIN
        if truncated:
            # A run stopped early: windows that closed well before the last record that
            # arrived are required, later ones are scored only if they came.
            end = max(b["close"] for key, b in centre.items() if tuple(int(v) for v in key.split("|")) in block)
            end -= M.CUT_MARGIN
        for key, b in centre.items():
            k = tuple(int(v) for v in key.split("|"))
            required = b["close"] <= end
            if k not in block:
                if required:
                    self.missing.append(f"{casedir}: no record of carrier {k[0]} frame {k[1]} slot {k[2]}")
                continue
            if any(key not in bursts for bursts in model.values()):
                self.missing.append(f"{casedir}: carrier {k[0]} frame {k[1]} slot {k[2]} missing in a model run")
                continue
            truth = np.frombuffer(b["truth"].encode(), dtype=np.uint8) - ord("0")
            shifted = [model[step][key]["errors"] if step in model else math.nan
                       for step in (-self.step, self.step)]
            self.rows.append((b["modulation"], late[k], f"{casedir}:{k[0]}", b["bits"],
                              sign_errors(block[k]["soft"], truth), b["errors"], *shifted))

    def table(self, modulation, after):
        """Bits and errors of block, model, model at -step and model at +step per burst, and the
        carrier of each burst, on which the bootstrap draws."""
        chosen = [r for r in self.rows if r[0] == modulation and r[1] == after]
        groups = sorted({r[2] for r in chosen})
        carrier = np.array([groups.index(r[2]) for r in chosen], dtype=int)
        return np.array([r[3:] for r in chosen], dtype=float).reshape(-1, 5), carrier


def gap_of(table, step, slope=None):
    """Block BER, model BER and the gap in dB by the model's local slope, or by a given slope."""
    bits, block, centre, low, high = table.sum(axis=0)
    if min(block, centre) <= 0:
        return None
    if slope is None:
        if min(low, high) <= 0 or low <= high:
            return None
        slope = (math.log10(low) - math.log10(high)) / (2.0 * step)
    return dict(block=block / bits, model=centre / bits, slope=slope,
                gap=(math.log10(block) - math.log10(centre)) / slope,
                shift=(math.log10(centre / bits) - math.log10(TARGET)) / slope)


def by_carrier(table, carrier, rng):
    """A bootstrap draw of whole carriers, because a carrier's loop ties its bursts together."""
    count = carrier.max() + 1
    picks = rng.integers(0, count, count)
    return np.concatenate([table[carrier == c] for c in picks])


def sign_flip(differences, rng, draws=100_000):
    """Excess of block over model errors, and the chance of an excess at least as large when
    each burst's difference takes either sign, as it would if block and model were exchangeable."""
    differences = differences[differences != 0]
    excess = int(differences.sum())
    if not len(differences):
        return 0, 1.0
    signs = rng.choice((-1.0, 1.0), size=(draws, len(differences)))
    return excess, float(np.mean(signs @ differences >= excess))


def score(args):
    data = Bursts()
    for casedir in args.casedirs:
        data.add_case(casedir, args.truncated)
    rng = np.random.default_rng(7)
    failed = list(data.missing)
    slopes = dict(zip(MODULATIONS, args.slope)) if args.slope else {}
    paired = args.paired is not None
    for modulation in MODULATIONS:
        early, _ = data.table(modulation, False)
        if len(early):
            bits, block, centre = early[:, :3].sum(axis=0)
            print(f"{modulation} pull-in: {len(early)} bursts, {int(bits)} bits, block {block / bits:.3e} "
                  f"({int(block)}), model {centre / bits:.3e} ({int(centre)})")
        table, carrier = data.table(modulation, True)
        if not len(table):
            failed.append(f"{modulation}: no settled burst")
            continue
        bits = int(table[:, 0].sum())
        ebn0 = data.ebn0[modulation]
        print(f"{modulation} settled at Eb/N0 {ebn0:.2f} dB: {len(table)} bursts on {carrier.max() + 1} carriers, "
              f"{bits} bits, block {table[:, 1].sum() / bits:.3e} ({int(table[:, 1].sum())}), "
              f"model {table[:, 2].sum() / bits:.3e} ({int(table[:, 2].sum())}), model at -{data.step:.1f} and "
              f"+{data.step:.1f} dB {table[:, 3].sum() / bits:.3e} and {table[:, 4].sum() / bits:.3e}")

        # Paired test of make test
        if paired:
            excess, chance = sign_flip(table[:, 1] - table[:, 2], rng)
            print(f"FIGURE {modulation}: block {excess:+d} errors over the model on the same bursts, "
                  f"{int(np.count_nonzero(table[:, 1] != table[:, 2]))} bursts differ, "
                  f"chance {chance:.4f} under exchanged signs, limit {args.paired}")
            if chance < args.paired:
                failed.append(f"{modulation}: the block's excess errors are unlikely under the null "
                              f"({chance:.4f} < {args.paired})")
            continue

        # Gap by the model's slope
        slope = slopes.get(modulation)
        at = gap_of(table, data.step, slope)
        if at is None:
            failed.append(f"{modulation}: no errors to compare, or the model BER does not fall with Eb/N0")
            continue
        gaps = []
        for _ in range(BOOTSTRAP):
            g = gap_of(by_carrier(table, carrier, rng), data.step, slope)
            if g is not None:
                gaps.append(g["gap"])
        low, high = np.percentile(gaps, [2.5, 97.5]) if len(gaps) > BOOTSTRAP // 2 else (math.inf, math.inf)
        print(f"{modulation} slope {at['slope']:.3f} decades/dB, model at 1e-2 at {ebn0 + at['shift']:.2f} dB")
        print(f"FIGURE {modulation} gap {at['gap']:+.3f} dB, 95% interval {low:+.3f} to {high:+.3f} dB "
              f"(bootstrap std {np.std(gaps):.3f} dB over carriers)")
        if slope is None and abs(at["shift"]) > data.step:
            failed.append(f"{modulation}: the model reaches 1e-2 at {ebn0 + at['shift']:.2f} dB, "
                          f"outside {data.step:.1f} dB of the operating point")
        verdict = "missed" if low > GAP_TARGET_DB else "met"
        print(f"TARGET {modulation} gap within {GAP_TARGET_DB:.1f} dB: {verdict}")
        if low > GAP_TARGET_DB:
            failed.append(f"{modulation}: the gap's interval lies above {GAP_TARGET_DB:.1f} dB")
    for text in failed:
        print("FAILED: " + text)
    return 1 if failed else 0


def main():
    global PULL_IN_SLOTS
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    c = sub.add_parser("case")
    for p in (c, sub.add_parser("sweep")):
        p.add_argument("outdir")
        p.add_argument("seed", type=int)
        p.add_argument("frames", type=float)
        p.add_argument("carriers", type=int)
    c.add_argument("--model-only", action="store_true")
    c.add_argument("--skip-model", action="store_true")
    for p in (c, sub.choices["sweep"]):
        p.add_argument("--ebn0", type=float, nargs=2)
        p.add_argument("--loop", type=int, nargs=4, metavar=("KP", "KI", "KA", "NA"),
                       help="tracking shifts, acquisition shift and length in place of the recommended gear")
        p.add_argument("--pull-in", type=int, default=PULL_IN_SLOTS, help="slots of each carrier counted apart")
        p.add_argument("--preset", action="store_true")
        p.add_argument("--hold", action="store_true")
    sub.choices["sweep"].add_argument("steps", type=float, nargs="+")
    s = sub.add_parser("score")
    s.add_argument("--paired", type=float)
    s.add_argument("--slope", type=float, nargs=2)
    s.add_argument("--truncated", action="store_true")
    s.add_argument("casedirs", nargs="+")
    args = parser.parse_args()
    if args.command != "score":
        PULL_IN_SLOTS = args.pull_in
        if args.loop:
            LOOP.update(zip(("kp", "ki", "acq_kp", "acq_count"), args.loop))
    if args.command == "score":
        return score(args)
    if args.command == "case":
        make_case(args)
    else:
        sweep(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
