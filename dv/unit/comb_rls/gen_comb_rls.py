"""Stimulus and expected values for the combiner's recursion (pyr_comb_rls).

Every burst is an init (lambda, power) and a sequence of updates (x, d). The
expected weights and a priori errors come from the reference model's
double-precision InverseQrRls, run on exactly the integers the testbench drives.
Each update also carries how far the model's fixed-point recursion, in the
documented word formats, has moved from double precision so far in the burst.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from pyrmodel import combiner, measure, receiver  # noqa: E402
from pyrmodel import params as P  # noqa: E402
from pyrmodel.stimulus import make_case  # noqa: E402
from pyrmodel.tables import Tables  # noqa: E402

SIZE = 8
FULL = 32767
LAMBDA_ONE = 0
LAMBDA_RESET = 0xFD71  # register reset value, about 0.99
LAMBDA_SMALL = 0xE000  # 0.875

EVENT_NONE = 0
EVENT_CLEAR = 1
EVENT_RESET = 2


# MODEL SEQUENCES
class Capture:
    """Records the (x, d) sequences the model's combine feeds its recursion."""

    def __init__(self):
        self.runs = []

    def __enter__(self):
        self.saved = combiner.InverseQrRls
        runs = self.runs

        class Recorder(self.saved):
            def __init__(self, size, lam, delta):
                super().__init__(size, lam, delta)
                self.record = {"xs": [], "ds": [], "train": None}
                runs.append(self.record)

            def update(self, x, d):
                self.record["xs"].append(np.array(x, dtype=complex))
                self.record["ds"].append(complex(d))
                return super().update(x, d)

        combiner.InverseQrRls = Recorder
        return self

    def __exit__(self, *exc):
        combiner.InverseQrRls = self.saved


def two_wave_runs(rng, count, snrs):
    tables = Tables()
    cfg = P.ReceiverConfig(antennas=4)
    with Capture() as cap:
        for i in range(count):
            measure.combiner_case(rng, tables, cfg, snrs[i % len(snrs)])
    return [(np.array(r["xs"]), np.array(r["ds"])) for r in cap.runs if r["xs"]]


def multipath_runs(rng, count):
    tables = Tables()
    cfg = P.ReceiverConfig(antennas=4)
    with Capture() as cap:
        for i in range(count):
            tsc = int(rng.integers(P.NUM_TSC))
            interferers = [] if i % 2 else [
                {"cir_db": 6.0, "angle": float(rng.uniform(-60, 60)), "tsc": (tsc + 3) % 8,
                 "profile": "two_path", "fading": "rayleigh", "timing": float(rng.uniform(-3, 3))}]
            case = make_case(rng, tables, "gmsk" if i % 3 else "8psk", tsc, "urban6", "rayleigh",
                             ebn0_db=float(rng.uniform(12, 30)), antennas=4,
                             angle=float(rng.uniform(-30, 30)), timing=float(rng.uniform(-1, 1)),
                             interferers=interferers)
            receiver.process(case.window.samples, receiver.job_for_window(case.window), tables, cfg)
    return [(np.array(r["xs"]), np.array(r["ds"])) for r in cap.runs if r["xs"]]


def random_run(rng, length, dead=None):
    gains = 10.0 ** (rng.uniform(-1.0, 0.3, SIZE))
    if dead is not None:
        gains[dead] = 0.0
    w_true = (rng.normal(size=SIZE) + 1j * rng.normal(size=SIZE)) * 0.3
    xs = (rng.normal(size=(length, SIZE)) + 1j * rng.normal(size=(length, SIZE))) * gains / math.sqrt(2)
    noise = (rng.normal(size=length) + 1j * rng.normal(size=length)) * 0.05
    ds = xs @ np.conj(w_true) + noise
    return xs, ds


# QUANTIZATION AND EXPECTED VALUES
def to_ints(xs, ds, rms):
    """Scales to rms LSB per element and rounds, saturating at 16 bits."""
    scale = rms / math.sqrt(np.mean(np.abs(xs) ** 2))
    def q(v):
        return np.clip(np.round(np.real(v) * scale), -FULL - 1, FULL) + 1j * np.clip(
            np.round(np.imag(v) * scale), -FULL - 1, FULL)
    return q(xs), q(ds)


def expected(xs, ds, lam_code, power):
    lam = 1.0 if lam_code == 0 else lam_code / 65536.0
    rls = combiner.InverseQrRls(SIZE, lam, P.ReceiverConfig().rls_delta * power)
    fixed = combiner.FixedQrRls(SIZE, lam, power)
    out = []
    drift = 0.0
    for x, d in zip(xs, ds):
        err = rls.update(x, d)
        fixed.update(x, d)
        drift = max(drift, float(np.max(np.abs(fixed.weights() - rls.w))))
        out.append((rls.w.copy(), err, drift))
    return out


def train_power(xs, train):
    return max(1, int(round(float(np.mean(np.abs(xs[:train]) ** 2)))))


# BURSTS
def bursts_for(mode, rng):
    """Yields (lam_code, xs, ds, train, event, event_at)."""
    rms_levels = {"small": 24.0, "mid": 1500.0, "full": 11000.0}
    lambdas = (LAMBDA_ONE, LAMBDA_RESET, LAMBDA_SMALL)
    if mode == "twowave":
        for i, (xs, ds) in enumerate(two_wave_runs(rng, 6, (10, 20, 30))):
            level = ("mid", "full", "small")[i % 3]
            yield lambdas[i % 3], *to_ints(xs, ds, rms_levels[level]), 20, EVENT_NONE, 0
    elif mode == "multipath":
        for i, (xs, ds) in enumerate(multipath_runs(rng, 6)):
            level = ("full", "mid", "small")[i % 3]
            yield lambdas[(i + 1) % 3], *to_ints(xs, ds, rms_levels[level]), 20, EVENT_NONE, 0
    elif mode == "random":
        for i in range(9):
            length = int(rng.integers(20, 151))
            xs, ds = random_run(rng, length)
            level = ("small", "mid", "full")[i % 3]
            yield lambdas[(i // 3) % 3], *to_ints(xs, ds, rms_levels[level]), 20, EVENT_NONE, 0
        # A dead element at every lambda: its direction is never excited, so its factor grows
        # by lambda^-1/2 an update and saturates in the fixed point, which must not reach
        # the weights.
        for lam in lambdas:
            xs, ds = random_run(rng, 142, dead=3)
            yield lam, *to_ints(xs, ds, rms_levels["mid"]), 20, EVENT_NONE, 0
        # No input at all: the weights stay zero and the error is the reference.
        ds = np.round((rng.normal(size=142) + 1j * rng.normal(size=142)) * rms_levels["mid"])
        yield LAMBDA_SMALL, np.zeros((142, SIZE), dtype=complex), ds, 20, EVENT_NONE, 0
    elif mode == "events":
        runs = two_wave_runs(rng, 2, (20,))
        for i in range(8):
            xs, ds = runs[i % 2] if i % 2 == 0 else random_run(rng, 60)
            event = (EVENT_CLEAR, EVENT_NONE, EVENT_RESET, EVENT_NONE)[i % 4]
            at = int(rng.integers(3, 40))
            yield lambdas[i % 3], *to_ints(xs, ds, rms_levels["mid"]), 20, event, at
    else:
        raise ValueError(mode)


def write_case(path, bursts):
    lines = []
    total = 0
    for lam_code, xs, ds, train, event, at in bursts:
        power = train_power(xs, train)
        exp = expected(xs, ds, lam_code, power)
        lines.append(f"B {lam_code} {power} {len(xs)} {event} {at}")
        for x, d, (w, e, drift) in zip(xs, ds, exp):
            xv = " ".join(f"{int(v.real)} {int(v.imag)}" for v in x)
            lines.append(f"U {xv} {int(d.real)} {int(d.imag)}")
            wv = " ".join(f"{v.real:.12e} {v.imag:.12e}" for v in w)
            lines.append(f"W {wv} {e.real:.12e} {e.imag:.12e} {drift:.12e}")
        total += len(xs)
    lines.append("E")
    path.write_text("\n".join(lines) + "\n")
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    bursts = list(bursts_for(args.mode, rng))
    total = write_case(out / "cases.txt", bursts)
    print(f"{args.mode}: {len(bursts)} bursts, {total} updates")


if __name__ == "__main__":
    main()
