"""End-to-end check of the model in double precision, with a few figures."""

import sys
import time

import numpy as np

from . import measure, receiver, stimulus
from . import params as P
from .tables import Tables

HIGH_EBN0 = 40.0
BURSTS_PER_CASE = 6


def exact_cases(tables):
    """Hard decisions equal the transmitted bits at high SNR."""
    failures = []
    rows = []
    builds = (("MON4", P.ReceiverConfig(antennas=4)), ("MON1", P.ReceiverConfig(antennas=1, combiner="select")))
    for build, cfg in builds:
        for profile in ("single", "urban6"):
            for mod in (stimulus.GMSK, stimulus.PSK8):
                rng = np.random.default_rng(100 + len(rows))
                errors = bits = 0
                start = time.time()
                for i in range(BURSTS_PER_CASE):
                    case = stimulus.make_case(
                        rng, tables, mod, i % P.NUM_TSC, profile, "static", HIGH_EBN0, cfg.antennas,
                        timing=rng.uniform(-6.0, 6.0), half_sample=i % 2,
                    )
                    res = receiver.process(case.window.samples, receiver.job_for_window(case.window), tables, cfg)
                    n = len(case.burst.bits)
                    bits += n
                    if res.hard_bits is None or len(res.hard_bits) != n:
                        errors += n
                    else:
                        errors += int(np.count_nonzero(res.hard_bits != case.burst.bits))
                per_burst = (time.time() - start) / BURSTS_PER_CASE
                rows.append((build, profile, mod, errors, bits, per_burst))
                if errors:
                    failures.append(f"{build} {profile} {mod}: {errors} of {bits} bits wrong")
    return rows, failures


def main():
    tables = Tables()
    print("Exact decisions at Eb/N0 %.0f dB, static channels, timing within +-6 symbols" % HIGH_EBN0)
    rows, failures = exact_cases(tables)
    for build, profile, mod, errors, bits, per_burst in rows:
        print(f"  {build} {profile:8} {mod:5} {errors:5d} errors in {bits:5d} bits, {1000 * per_burst:5.1f} ms per burst")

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
        print("SELFTEST FAILED")
        return 1
    print("SELFTEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
