import math
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import numpy as np
from dataclasses import replace
from pyrmodel import params as P, stimulus, receiver, chanest, sync as syncmod, tables as T
from pyrmodel.tables import Tables

# LATE5 PROFILE
# The sync bench's late5: a -10 dB path 5 symbols before the 0 dB path.
stimulus.PROFILES["late5"] = stimulus.Profile("late5", (0.0, 5.0), (-10.0, 0.0), (0.0, 6.0))
_orig = stimulus.draw_paths
def draw_paths(profile, rng=None, fading="rayleigh", angle=0.0):
    if fading != "phase":
        return _orig(profile, rng, fading, angle)
    powers = profile.powers(); offs = profile.angle_offsets()
    return [stimulus.Path(float(d), complex(math.sqrt(p) * np.exp(1j * rng.uniform(0, 2 * math.pi))), angle + offs[i])
            for i, (d, p) in enumerate(zip(profile.delays, powers))]
stimulus.draw_paths = draw_paths

# Arguments: antennas, bursts, seed, spread (mid: main path within about +-3 symbols,
# main8: within +-8), and the tap counts to try, for example 7,9.
antennas = int(sys.argv[1]); count = int(sys.argv[2]); seed = int(sys.argv[3]); spread = sys.argv[4]
taps_list = [int(x) for x in sys.argv[5].split(",")] if len(sys.argv) > 5 else [7]
cfg = P.ReceiverConfig(antennas=antennas)
tabs = {L: Tables(num_taps=L) for L in taps_list}
base = tabs[7]
rng = np.random.default_rng(seed)
ebn0 = 30.0 - 10 * math.log10(3.0)
rows = []
t0 = time.time()
for i in range(count):
    if spread == "main8":
        timing = rng.uniform(-8.0, 8.0) - 5.0
    else:
        timing = rng.uniform(-3.0, 3.0) - 2.5
    case = stimulus.make_case(rng, base, stimulus.PSK8, i % P.NUM_TSC, "late5", "phase", ebn0, antennas,
                              angle=rng.uniform(-60, 60), timing=timing)
    job = receiver.job_for_window(case.window)
    out = {"timing": timing, "tsc": i % P.NUM_TSC}
    for L, tb in tabs.items():
        res = receiver.process(case.window.samples, job, tb, cfg)
        n = len(case.burst.bits)
        ok = res.hard_bits is not None and res.sync.tsc == case.burst.tsc and res.sync.modulation == stimulus.PSK8
        err = int(np.count_nonzero(res.hard_bits != case.burst.bits)) if ok else -1
        snr = res.chan.snr_db if res.chan is not None else float("nan")
        out[L] = (err, n, snr, res.sync.start)
        if L == 7 and ok:
            # oracle placement: every LS start, the one whose fit leaves the best SNR
            sres = res.sync
            span = 2 * L
            starts = syncmod.num_lags(cfg) - span + 1
            r0 = syncmod.region_start(case.window.nominal, tb, cfg)
            best = None
            for s in range(starts):
                ms = r0 + s + 2 * (L - 1 - P.REF_OFFSET)
                sr = replace(sres, start=s, mid_start=ms)
                try:
                    ch = chanest.estimate(case.window.samples, sr, tb, cfg)
                except Exception:
                    continue
                if best is None or ch.snr_db > best[0]:
                    best = (ch.snr_db, s, sr, ch)
            rec = res.record
            r2 = receiver.finish(case.window.samples, job, replace(rec), best[2], best[3], tb, cfg)
            e2 = int(np.count_nonzero(r2.hard_bits != case.burst.bits))
            out["oracle"] = (e2, n, best[0], best[1])
            # placement on the excess windows instead of the plain ones
            m = 1; t = sres.tsc
            sx = int(np.argmax(sres.excess_metric[m, t]))
            msx = r0 + sx + 2 * (L - 1 - P.REF_OFFSET)
            srx = replace(sres, start=sx, mid_start=msx)
            chx = chanest.estimate(case.window.samples, srx, tb, cfg)
            r3 = receiver.finish(case.window.samples, job, replace(rec), srx, chx, tb, cfg)
            out["excess"] = (int(np.count_nonzero(r3.hard_bits != case.burst.bits)), n, chx.snr_db, sx)
    rows.append(out)
print(f"antennas {antennas} bursts {count} seed {seed} spread {spread} ({time.time()-t0:.0f} s)")
for key in taps_list + ["oracle", "excess"]:
    vals = [r[key] for r in rows if key in r]
    good = [v for v in vals if v[0] >= 0]
    bits = sum(v[1] for v in good); errs = sum(v[0] for v in good)
    snrs = np.array([v[2] for v in good])
    bad = [v for v in good if v[0] > 0]
    print(f"{key}: bursts {len(good)}/{len(vals)} BER {errs}/{bits} = {errs/max(bits,1):.4f}, bursts with errors {len(bad)}, "
          f"SNR min {snrs.min():.1f} median {np.median(snrs):.1f}, SNR<15 dB: {int(np.sum(snrs<15))}")
# placement detail of the bursts with errors
for r in rows:
    if r[7][0] > 0 or r[7][2] < 15:
        print("  tsc %d" % r["tsc"], end="")
        print("  timing %.2f  L7 err %d snr %.1f start %d | oracle err %s snr %.1f start %s" % (
            r["timing"], r[7][0], r[7][2], r[7][3], r.get("oracle", (None,))[0], r.get("oracle", (0, 0, float('nan')))[2], r.get("oracle", (0,0,0,None))[3])
            + (" | excess err %d snr %.1f start %d" % (r["excess"][0], r["excess"][2], r["excess"][3]) if "excess" in r else "")
            + "".join(f" | L{L} err {r[L][0]} snr {r[L][2]:.1f}" for L in taps_list if L != 7))
