"""Command line: tables, burst windows, wideband streams and measurements."""

import argparse
import math
import os
import sys

import numpy as np

from . import channelizer, hexio, measure, receiver, stimulus, toplevel
from . import params as P
from .tables import Tables, midamble_report


def _config(args):
    cfg = P.ReceiverConfig(antennas=args.antennas, combiner="rls" if args.antennas > 1 else "select")
    return cfg


# TABLES
def cmd_tables(args):
    os.makedirs(args.out, exist_ok=True)
    t = Tables()
    hexio.write_words(os.path.join(args.out, "midambles.hex"), t.midamble_words(), 26)
    hexio.write_words(os.path.join(args.out, "layout.hex"), t.layout, 8)
    hexio.write_words(os.path.join(args.out, "labels.hex"), t.labels, 3)
    pinv = np.zeros(8 * 8 * 32, dtype=int)  # address (8 t + k) * 32 + n
    for t_idx in range(P.NUM_TSC):
        q = t.pinv(t_idx, quantized=True)
        for k in range(q.shape[0]):
            pinv[(8 * t_idx + k) * 32 : (8 * t_idx + k) * 32 + q.shape[1]] = q[k]
    hexio.write_words(os.path.join(args.out, "pinv.hex"), [hexio.twos(v, 16) for v in pinv], 16)
    with open(os.path.join(args.out, "bank.txt"), "w") as f:
        for off, val in t.register_image():
            f.write(f"{off:04x} {val:08x}\n")
    q = channelizer.prototype_codes(channelizer.design_prototype())
    hexio.write_words(os.path.join(args.out, "proto.hex"), [hexio.twos(v, P.PROTO_BITS) for v in q], P.PROTO_BITS)
    lines = midamble_report(t)
    lines.append(f"prototype: {P.PROTO_TAPS} taps, {P.PROTO_BITS}-bit codes summing to {int(q.sum())}, largest {int(q.max())}")
    lines += channelizer.prototype_report(q.astype(float)).lines()
    with open(os.path.join(args.out, "report.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    print("\n".join(lines))


# BURST WINDOWS
def _parse_interferer(text):
    if not text:
        return []
    fields = text.split(",")
    spec = {"cir_db": float(fields[0]), "angle": float(fields[1]) if len(fields) > 1 else -40.0}
    if len(fields) > 2 and fields[2] == "same":
        spec["same_tsc"] = True
    if len(fields) > 3:
        spec["timing"] = float(fields[3])
    return [spec]


def burst_cases(args, tables):
    """Yield (case, job) pairs of quantized windows for the options given."""
    rng = np.random.default_rng(args.seed)
    scale = (1 << (P.IQ_BITS - 1)) * 10.0 ** (args.level / 20.0)
    for i in range(args.count):
        mod = args.modulation
        if mod == "mix":
            mod = stimulus.GMSK if rng.integers(2) == 0 else stimulus.PSK8
        tsc = int(rng.integers(P.NUM_TSC))
        inter = []
        for spec in _parse_interferer(args.interferer):
            spec = dict(spec)
            spec["tsc"] = tsc if spec.pop("same_tsc", False) else (tsc + 1 + int(rng.integers(7))) % 8
            spec.setdefault("timing", rng.uniform(-4.0, 4.0))
            inter.append(spec)
        empty = args.empty_every > 0 and i % args.empty_every == args.empty_every - 1
        case = stimulus.make_case(
            rng, tables, mod, tsc, args.profile, args.fading, args.ebn0, args.antennas,
            angle=0.0, timing=rng.uniform(-args.timing_spread, args.timing_spread), freq_hz=args.freq,
            interferers=inter, half_sample=int(rng.integers(2)), empty=empty,
        )
        q, clips = stimulus.quantize_iq(case.window.samples, scale)
        case.window.samples = q
        job = receiver.JobDesc(
            carrier=i % P.NUM_CARRIERS, frame=i // 8, slot=i % 8, nominal=case.window.nominal,
            half_sample=case.window.half_sample, timestamp=1000 * i, clip_count=clips,
            power_db=channelizer.power_dbfs(q), sequence=i // P.NUM_CARRIERS,
        )
        yield case, job, empty


def cmd_bursts(args):
    os.makedirs(args.out, exist_ok=True)
    tables = Tables()
    cfg = _config(args)
    windows, records, jobs_txt, sync_txt, expected, truth = [], [], [], [], [], []
    for case, job, empty in burst_cases(args, tables):
        res = receiver.process(case.window.samples, job, tables, cfg)
        windows.append(case.window.samples)
        records.append(res.record)
        s = res.sync
        jobs_txt.append([job.carrier, job.frame, job.slot, case.window.samples.shape[1], job.nominal, job.half_sample])
        sync_txt.append([int(s.no_burst), int(s.ambiguous), int(s.modulation != stimulus.GMSK), s.tsc, s.mid_start, s.timing_code])
        exp = {"sync": {k: getattr(s, k) for k in ("no_burst", "ambiguous", "modulation", "tsc", "start", "peak_lag", "timing", "timing_code", "mid_start", "peak_energy", "region_energy")}}
        if res.chan is not None:
            exp["chan"] = {"h": res.chan.h, "noise": res.chan.noise, "snr_db": res.chan.snr_db, "cir_db": res.chan.cir_db, "freq_hz": res.chan.freq_hz}
            exp["comb"] = {"c": res.comb.c, "sigma2": res.comb.sigma2, "stream": res.comb.stream}
            exp["pre"] = {"b_right": res.pre_right.b, "b_left": res.pre_left.b, "sigma2": res.sigma2_out}
            exp["points"] = res.points
            exp["soft"] = res.record.soft
        expected.append(exp)
        truth.append({
            "empty": empty, "modulation": case.burst.modulation, "tsc": case.burst.tsc,
            "points": case.burst.points, "bits": case.burst.bits, "timing": case.truth_timing,
        })
    hexio.write_windows(os.path.join(args.out, "windows.hex"), windows)
    hexio.write_text(os.path.join(args.out, "jobs.txt"), jobs_txt)
    hexio.write_text(os.path.join(args.out, "sync.txt"), sync_txt)
    hexio.write_records(os.path.join(args.out, "records.hex"), records)
    hexio.write_json(os.path.join(args.out, "expected.json"), expected)
    hexio.write_json(os.path.join(args.out, "truth.json"), truth)
    wrong = sum(1 for e, t in zip(expected, truth) if not t["empty"] and ("points" not in e or np.any(np.asarray(e["points"]) != np.asarray(t["points"]))))
    print(f"{len(records)} bursts written to {args.out}, {wrong} with a symbol error or no burst")


# WIDEBAND STREAM
def cmd_stream(args):
    os.makedirs(args.out, exist_ok=True)
    tables = Tables()
    rng = np.random.default_rng(args.seed)
    cfg = _config(args)
    plans, carriers = [], []
    bins = rng.permutation([b for b in range(P.NUM_BINS) if b not in (0, 32)])[: args.carriers]
    for c in range(args.carriers):
        offset = int(rng.integers(P.QSYM_PER_FRAME)) if not args.aligned else 0
        freq = float(rng.uniform(-args.freq, args.freq))
        slots = {}
        for s in range(P.SLOTS_PER_FRAME):
            mod = stimulus.GMSK if rng.integers(2) == 0 else stimulus.PSK8
            empty = args.empty_every > 0 and (c + s) % args.empty_every == 0
            slots[s] = stimulus.SlotPlan(mod, int(rng.integers(P.NUM_TSC)), args.level, args.profile, "static", empty=empty)
        plans.append(stimulus.CarrierPlan(int(bins[c]), offset, freq, slots))
        carriers.append(P.CarrierConfig(bin=int(bins[c]), frame_offset=offset, ring=c % 4))
    samples = int(round(args.frames * P.QSYM_PER_FRAME / 4.0 * P.SYMBOL_TIME * P.INPUT_RATE))
    # N0 = carrier power / (Eb/N0 * symbol rate), spread over the whole input band
    noise = args.level - args.ebn0 + 10.0 * math.log10(P.INPUT_RATE / float(P.SYMBOL_RATE))
    x, truths = stimulus.wideband_streams(plans, samples, rng, cfg.antennas, toplevel.frontend_latency(), noise, tables=tables)
    i_words, q_words, clips = stimulus.to_input_words(x)
    hexio.write_antenna_streams(args.out, i_words, q_words)
    res = toplevel.run(i_words + 1j * q_words, carriers, cfg, tables)
    hexio.write_records(os.path.join(args.out, "records.hex"), res.records)
    rows = []
    for r in res.records:
        rows.append([r.carrier, r.frame, r.slot, r.flags, r.tsc, int(r.modulation != stimulus.GMSK), r.gain, r.timing, r.freq_error, r.nco_freq, len(r.soft)])
    hexio.write_text(os.path.join(args.out, "records.txt"), rows)
    hexio.write_text(os.path.join(args.out, "carriers.txt"), [[c.bin, c.frame_offset, c.nco_freq, c.ring, c.loop_kp_shift, c.loop_ki_shift, c.slot_mask] for c in carriers])
    hexio.write_json(os.path.join(args.out, "truth.json"), [
        {"carrier": t.carrier, "frame": t.frame, "slot": t.slot, "modulation": t.burst.modulation, "tsc": t.burst.tsc,
         "bits": t.burst.bits, "empty": t.plan.empty} for t in truths])
    print(f"{samples} input samples, {len(res.records)} records, {clips} clipped input samples, written to {args.out}")


# MEASUREMENTS
def cmd_measure(args):
    tables = Tables()
    cfg = _config(args)
    if args.what == "ber":
        print(f"{'modulation':10} {'profile':10} {'Eb/N0':>6} {'BER':>10} {'bits':>8} {'lost':>5}")
        for mod in (stimulus.GMSK, stimulus.PSK8):
            for eb in args.points:
                b = measure.ber_point(eb, mod, args.profile, args.fading, args.count, args.seed, tables, cfg)
                line = f"{mod:10} {args.profile:10} {eb:6.1f} {b.ber:10.2e} {b.bits:8d} {b.lost:5d}"
                if mod == stimulus.PSK8:
                    gain = 10.0 * math.log10(args.antennas)
                    line += f"   AWGN theory with array gain {measure.ber_8psk_awgn(eb + gain):.2e}"
                print(line)
    elif args.what == "detect":
        for mod in (stimulus.GMSK, stimulus.PSK8):
            d = measure.detection_figure(args.ebn0, mod, args.profile, args.fading, args.count, args.seed, tables, cfg)
            print(f"{mod:5} {args.profile:10} Eb/N0 {args.ebn0:4.1f} dB: modulation {d.modulation_ok}/{d.bursts}, "
                  f"timing {d.timing_ok}/{d.bursts}, both {d.rate:.4f}, TSC {d.tsc_ok}/{d.bursts}, no-burst {d.no_burst}")
    elif args.what == "combiner":
        for snr in (10.0, 20.0):
            f = measure.combiner_figure(snr, args.count, args.seed, tables, P.ReceiverConfig(antennas=4))
            print(f"SNR {snr:4.1f} dB: RLS {f.rls_db:6.2f} dB, Wiener {f.wiener_db:6.2f} dB, gap {f.gap_db:5.2f} dB, "
                  f"after training {f.train_db:6.2f} dB, max SINR {f.max_sinr_db:6.2f} dB ({f.bursts} bursts)")


def main(argv=None):
    ap = argparse.ArgumentParser(prog="python3 -m pyrmodel", description=__doc__)
    sub = ap.add_subparsers(dest="command", required=True)

    a = sub.add_parser("tables", help="training sequences, layout, labels, pseudo-inverses and prototype")
    a.add_argument("out")
    a.set_defaults(func=cmd_tables)

    def common(p):
        p.add_argument("--seed", type=int, default=1)
        p.add_argument("--antennas", type=int, choices=(1, 4), default=4)
        p.add_argument("--profile", choices=sorted(stimulus.PROFILES), default="single")
        p.add_argument("--fading", choices=("static", "rayleigh"), default="static")
        p.add_argument("--ebn0", type=float, default=20.0)

    b = sub.add_parser("bursts", help="capture windows with expected sync, channel and records")
    b.add_argument("out")
    common(b)
    b.add_argument("--count", type=int, default=16)
    b.add_argument("--modulation", choices=("gmsk", "8psk", "mix"), default="mix")
    b.add_argument("--interferer", default="", help="C/I dB,angle[,same[,timing]]")
    b.add_argument("--empty-every", type=int, default=0)
    b.add_argument("--freq", type=float, default=0.0)
    b.add_argument("--timing-spread", type=float, default=8.0)
    b.add_argument("--level", type=float, default=-12.0, help="rms per antenna, dB full scale of 12 bits")
    b.set_defaults(func=cmd_bursts)

    s = sub.add_parser("stream", help="antenna streams and the records they must give")
    s.add_argument("out")
    common(s)
    s.add_argument("--carriers", type=int, default=35)
    s.add_argument("--frames", type=float, default=2.0)
    s.add_argument("--aligned", action="store_true")
    s.add_argument("--freq", type=float, default=1000.0)
    s.add_argument("--empty-every", type=int, default=0)
    s.add_argument("--level", type=float, default=-30.0, help="rms per carrier, dB full scale of 16 bits")
    s.set_defaults(func=cmd_stream)

    m = sub.add_parser("measure", help="BER, detection or combiner SINR")
    m.add_argument("what", choices=("ber", "detect", "combiner"))
    common(m)
    m.add_argument("--count", type=int, default=100)
    m.add_argument("--points", type=float, nargs="+", default=[0.0, 3.0, 6.0, 9.0])
    m.set_defaults(func=cmd_measure)

    args = ap.parse_args(argv)
    args.func(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
