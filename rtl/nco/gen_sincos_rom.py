#!/usr/bin/env python3
import math
import pathlib

ENTRIES = 1024
PHASE_STEPS = 8192
AMPLITUDE = 32767
MAG_W = 15


def entry(k):
    """Cosine and sine of (k + 0.5) 2 pi / 8192, scaled by 32767 and rounded."""
    angle = (k + 0.5) * 2.0 * math.pi / PHASE_STEPS
    cos_mag = int(math.floor(AMPLITUDE * math.cos(angle) + 0.5))
    sin_mag = int(math.floor(AMPLITUDE * math.sin(angle) + 0.5))
    return cos_mag, sin_mag


def main():
    lines = [
        "// First-octant cosine and sine table of the NCO, written by gen_sincos_rom.py.",
        "module pyr_nco_sincos_rom (",
        "    input  logic [ 9:0] index,",
        "    output logic [14:0] cos_mag,",
        "    output logic [14:0] sin_mag",
        ");",
        "",
        "  always_comb begin",
        "    unique case (index)",
    ]
    for k in range(ENTRIES):
        c, s = entry(k)
        lines.append(f"      10'd{k}: {{cos_mag, sin_mag}} = {{15'd{c}, 15'd{s}}};")
    lines += [
        "      default: {cos_mag, sin_mag} = '0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    out = pathlib.Path(__file__).with_name("pyr_nco_sincos_rom.sv")
    out.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
