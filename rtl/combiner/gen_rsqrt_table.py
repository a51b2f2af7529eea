"""Seed table of pyr_comb_rls_rsqrt: prints the SystemVerilog case arms.

Entry {odd, m} covers u in [1 + m/256, 1 + (m+1)/256) for odd = 0 and
[2 + m/128, 2 + (m+1)/128) for odd = 1. It holds y0 (Q0.18), chosen so the
relative error of y0 is equal and opposite at both ends, and y0^3 (Q0.18).
"""
import math


def entries():
    for odd in (0, 1):
        for m in range(256):
            lo = (1 + m / 256) if odd == 0 else (2 + m / 128)
            hi = (1 + (m + 1) / 256) if odd == 0 else (2 + (m + 1) / 128)
            y0 = round(2.0 / (math.sqrt(lo) + math.sqrt(hi)) * 2**18)
            c0 = round((y0 / 2**18) ** 3 * 2**18)
            yield (odd << 8) | m, y0, c0


if __name__ == "__main__":
    for index, y0, c0 in entries():
        print(f"      9'd{index}: seed_lookup = {{18'd{y0}, 18'd{c0}}};")
