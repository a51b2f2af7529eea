#!/usr/bin/env python3
"""Write the channelizer's constant tables: the FFT twiddles and the AGC gain mantissas.

pyr_chan_twiddle_rom.sv: entry e holds round(16384 cos(2 pi e / 64)) and round(-16384 sin(2 pi e / 64)),
e = 0 to 45, the exponents the two twiddle stages of the 64-point FFT use.
pyr_chan_gain_rom.sv: entry r holds round(32768 * 2^(r / 12)), r = 0 to 11.
"""

import math
import pathlib

TWIDDLES = 46
TWIDDLE_ONE = 16384
MANTISSAS = 12
MANTISSA_ONE = 32768


def twiddle(e):
    angle = 2.0 * math.pi * e / 64
    re = int(math.floor(TWIDDLE_ONE * math.cos(angle) + 0.5))
    im = int(math.floor(-TWIDDLE_ONE * math.sin(angle) + 0.5))
    return re, im


def mantissa(r):
    return int(math.floor(MANTISSA_ONE * 2.0 ** (r / 12) + 0.5))


def signed_literal(value, width):
    if value < 0:
        return f"-{width}'sd{-value}"
    return f"{width}'sd{value}"


def twiddle_rom():
    lines = [
        "// FFT twiddle table of the channelizer, written by gen_chan_roms.py.",
        "module pyr_chan_twiddle_rom (",
        "    input  logic        [ 5:0] index,",
        "    output logic signed [15:0] tw_re,",
        "    output logic signed [15:0] tw_im",
        ");",
        "",
        "  always_comb begin",
        "    unique case (index)",
    ]
    for e in range(TWIDDLES):
        re, im = twiddle(e)
        lines.append(
            f"      6'd{e}: {{tw_re, tw_im}} = {{{signed_literal(re, 16)}, {signed_literal(im, 16)}}};")
    lines += [
        "      default: {tw_re, tw_im} = {16'sd16384, 16'sd0};",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def gain_rom():
    lines = [
        "// AGC gain mantissa table of the channelizer, written by gen_chan_roms.py.",
        "module pyr_chan_gain_rom (",
        "    input  logic [ 3:0] index,",
        "    output logic [15:0] mantissa",
        ");",
        "",
        "  always_comb begin",
        "    unique case (index)",
    ]
    for r in range(MANTISSAS):
        lines.append(f"      4'd{r}: mantissa = 16'd{mantissa(r)};")
    lines += [
        "      default: mantissa = 16'd32768;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    here = pathlib.Path(__file__).parent
    (here / "pyr_chan_twiddle_rom.sv").write_text(twiddle_rom())
    (here / "pyr_chan_gain_rom.sv").write_text(gain_rom())


if __name__ == "__main__":
    main()
