"""End-to-end check of the model in double precision, with a few figures."""

import math
import sys
import time
from dataclasses import replace

import numpy as np

from . import chanest, demap, fixed, measure, receiver, stimulus, sync
from . import params as P
from .tables import Tables

HIGH_EBN0 = 40.0
BURSTS_PER_CASE = 6


def given_hypothesis(sres, window, tables, cfg, modulation, tsc):
    """Sync's candidate LS windows and timing for a given modulation and TSC."""
    m = sync.MODULATIONS.index(modulation)
    span = 2 * tables.num_taps
    energy = sres.lag_energy[m, tsc]
    peak, first, last = sync.candidate_starts(energy, span)
    timing, code = sync.fit_timing(energy, peak, window.half_sample, cfg)
    r0 = sync.region_start(window.nominal, tables, cfg)
    return replace(sres, no_burst=False, ambiguous=False, found_empty=False, modulation=modulation, tsc=tsc,
                   start=first, starts=last - first, peak_lag=peak, timing=timing, timing_code=code,
                   mid_start=r0 + first + 2 * (tables.num_taps - 1 - P.REF_OFFSET))


def exact_cases(tables):
    """Hard decisions equal the transmitted bits at high SNR. A burst that sync takes for the
    wrong modulation or TSC is decoded again with the right ones, and must then be exact too.
    Such a miss fails on the single path, where the detection target applies. On urban6 it is
    counted, because blind detection there has no target and its rates have tests of their own."""
    failures = []
    rows = []
    builds = (("MON4", P.ReceiverConfig(antennas=4)), ("MON1", P.ReceiverConfig(antennas=1, combiner="select")))
    for build, cfg in builds:
        for profile in ("single", "urban6"):
            for mod in (stimulus.GMSK, stimulus.PSK8):
                rng = np.random.default_rng(100 + len(rows))
                errors = bits = missed = 0
                start = time.time()
                for i in range(BURSTS_PER_CASE):
                    case = stimulus.make_case(
                        rng, tables, mod, i % P.NUM_TSC, profile, "static", HIGH_EBN0, cfg.antennas,
                        timing=rng.uniform(-6.0, 6.0), half_sample=i % 2,
                    )
                    job = receiver.job_for_window(case.window)
                    res = receiver.process(case.window.samples, job, tables, cfg)
                    if res.record.no_burst or res.sync.modulation != mod or res.sync.tsc != case.burst.tsc:
                        missed += 1
                        sres = given_hypothesis(res.sync, case.window, tables, cfg, mod, case.burst.tsc)
                        ch = chanest.estimate(case.window.samples, sres, tables, cfg)
                        sres = receiver.placed(sres, ch)
                        rec = demap.Record(num_taps=tables.num_taps, evm=demap.NO_VALUE)
                        res = receiver.finish(case.window.samples, job, rec, sres, ch, tables, cfg)
                    n = len(case.burst.bits)
                    bits += n
                    errors += int(np.count_nonzero(res.hard_bits != case.burst.bits))
                per_burst = (time.time() - start) / BURSTS_PER_CASE
                rows.append((build, profile, mod, errors, bits, missed, per_burst))
                if errors:
                    failures.append(f"{build} {profile} {mod}: {errors} of {bits} bits wrong")
                if missed and profile == "single":
                    failures.append(f"{build} {profile} {mod}: {missed} bursts with a wrong detection")
    return rows, failures


def cordic_cases():
    """The estimator's CORDIC against the points that its document gives and against
    the common blocks' error bounds on random normalized inputs."""
    failures = []
    table = [524288, 309505, 163534, 83012, 41667, 20854, 10430, 5215, 2608, 1304, 652, 326, 163, 81, 41, 20]
    if fixed.CORDIC_ATAN != table:
        failures.append("CORDIC arctangent table")
    points = (((0, 0), (18183, 0)), ((-(1 << 23), -(1 << 23)), (-24576, 11863305)), ((-(1 << 23), -1), (-32768, None)))
    for (i, q), (angle, magnitude) in points:
        got = fixed.cordic_vector(i, q)
        if got[0] != angle or (magnitude is not None and got[1] != magnitude):
            failures.append(f"CORDIC ({i}, {q}): {got}, expected angle {angle} magnitude {magnitude}")

    rng = np.random.default_rng(7)
    worst_angle = worst_magnitude = 0.0
    for _ in range(20000):
        size = 1 << int(rng.integers(1, 24))
        i, q = (int(v) for v in rng.integers(-size, size, 2))
        if i == 0 and q == 0:
            continue
        angle, magnitude = fixed.cordic_vector(i, q)
        exact = math.atan2(q, i) / (2.0 * math.pi) * fixed.ANGLE_STEPS
        error = abs((angle - exact + fixed.ANGLE_STEPS / 2) % fixed.ANGLE_STEPS - fixed.ANGLE_STEPS / 2)
        length = math.hypot(i, q)
        worst_angle = max(worst_angle, error / (1.0 + fixed.CORDIC_B / length))
        worst_magnitude = max(worst_magnitude, abs(magnitude - length) / (1.0 + length * 2.0**-18))
    if worst_angle > 1.0 or worst_magnitude > 1.0:
        failures.append(f"CORDIC bound: angle {worst_angle:.3f}, magnitude {worst_magnitude:.3f} of the bound")
    return worst_angle, worst_magnitude, failures


def main():
    tables = Tables()
    worst_angle, worst_magnitude, failures = cordic_cases()
    print(f"CORDIC, worst error as a fraction of its bound: angle {worst_angle:.3f}, magnitude {worst_magnitude:.3f}")
    print("Exact decisions at Eb/N0 %.0f dB, static channels, timing within +-6 symbols" % HIGH_EBN0)
    rows, decision_failures = exact_cases(tables)
    failures += decision_failures
    for build, profile, mod, errors, bits, missed, per_burst in rows:
        print(f"  {build} {profile:8} {mod:5} {errors:5d} errors in {bits:5d} bits, {missed} of {BURSTS_PER_CASE} "
              f"bursts detected wrong, {1000 * per_burst:5.1f} ms per burst")

    print("Detection at Eb/N0 3 dB, MON4, modulation right and timing within half a sample")
    for profile in ("single", "urban6"):
        for mod in (stimulus.GMSK, stimulus.PSK8):
            d = measure.detection_figure(3.0, mod, profile, "static", 200, 5, tables, P.ReceiverConfig(antennas=4))
            print(f"  {profile:8} {mod:5} {d.rate:.3f} (modulation {d.modulation_ok}/{d.bursts}, timing {d.timing_ok}/{d.bursts})")

    print("Raw BER, MON4, static channels, against Gray 8PSK on AWGN with 6 dB array gain")
    cfg = P.ReceiverConfig(antennas=4)
    for mod, points in ((stimulus.GMSK, (0.0, 3.0)), (stimulus.PSK8, (6.0, 9.0))):
        for profile in ("single", "urban6"):
            for eb in points:
                b = measure.ber_point(eb, mod, profile, "static", 40, 9, tables, cfg)
                line = f"  {mod:5} {profile:8} Eb/N0 {eb:4.1f} dB  BER {b.ber:.2e}  ({b.bits} bits, {b.lost} bursts lost)"
                if mod == stimulus.PSK8:
                    line += f"  theory {measure.ber_8psk_awgn(eb + 6.02):.1e}"
                print(line)

    if failures:
        for f in failures:
            print("FAIL " + f)
        print("TEST FAILED")
        return 1
    print("TEST PASSED model self-test")
    return 0


if __name__ == "__main__":
    sys.exit(main())
