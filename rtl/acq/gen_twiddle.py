#!/usr/bin/env python3
"""Write the constant tables of the acquisition engine.

grd_acq_twiddle_rom.sv holds the FFT twiddle octants: for a block of B points,
round(2^14 cos(2 pi a / B)) and round(2^14 sin(2 pi a / B)) for a = 0..B/8,
rounded half away from zero. The pipeline folds every other exponent onto this
octant. grd_acq_rotation_rom.sv holds the fine Doppler rotation,
round(127 cos(2 pi q / 64)) and round(127 sin(2 pi q / 64)) for q = 0..63.

Usage: gen_twiddle.py [DIR]
"""
import math
import os
import sys

FRAC = 14
BLOCKS = (8, 32, 128, 512, 2048, 8192)


def rnda(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


def entry(a, b):
    return rnda(2**FRAC * math.cos(2 * math.pi * a / b)), rnda(2**FRAC * math.sin(2 * math.pi * a / b))


def check(b):
    """The octant fold must give the full table."""
    q = b // 4
    for e in range(b):
        quad, rest = divmod(e, q)
        if rest <= b // 8:
            c0, s0 = entry(rest, b)
        else:
            s0, c0 = entry(q - rest, b)
        c, s = ((c0, s0), (-s0, c0), (-c0, -s0), (s0, -c0))[quad]
        if (c, s) != entry(e, b):
            raise SystemExit(f"octant fold differs at B={b} e={e}")


def rotation(out):
    lines = [
        "// Fine Doppler rotation table of the acquisition engine, written by gen_twiddle.py",
        "module grd_acq_rotation_rom (",
        "    input  logic        [5:0] i_index,",
        "    output logic signed [7:0] o_cos,",
        "    output logic signed [7:0] o_sin",
        ");",
        "",
        "  always_comb begin",
        "    case (i_index)",
    ]
    for q in range(64):
        c = rnda(127 * math.cos(2 * math.pi * q / 64))
        s = rnda(127 * math.sin(2 * math.pi * q / 64))
        cs = f"-8'sd{-c}" if c < 0 else f"8'sd{c}"
        ss = f"-8'sd{-s}" if s < 0 else f"8'sd{s}"
        lines.append(f"      6'd{q}: begin")
        lines.append(f"        o_cos = {cs};")
        lines.append(f"        o_sin = {ss};")
        lines.append("      end")
    lines += ["      default: begin", "        o_cos = '0;", "        o_sin = '0;", "      end",
              "    endcase", "  end", "", "endmodule", ""]
    with open(out, "w") as f:
        f.write("\n".join(lines))


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else os.path.dirname(os.path.abspath(__file__))
    out = os.path.join(folder, "grd_acq_twiddle_rom.sv")
    rotation(os.path.join(folder, "grd_acq_rotation_rom.sv"))
    lines = [
        "// Twiddle octant table of the acquisition FFT, written by gen_twiddle.py",
        "module grd_acq_twiddle_rom #(",
        "    parameter  int BLOCK   = 8,",
        "    localparam int INDEX_W = $clog2(BLOCK / 8 + 1)",
        ") (",
        "    input  logic [INDEX_W-1:0] i_index,",
        "    output logic [       14:0] o_cos,",
        "    output logic [       14:0] o_sin",
        ");",
        "",
    ]
    for b in BLOCKS:
        check(b)
        lines.append(f"  if (BLOCK == {b}) begin : g_block_{b}")
        lines.append("    always_comb begin")
        lines.append("      case (i_index)")
        for a in range(b // 8 + 1):
            c, s = entry(a, b)
            w = max(1, (b // 8).bit_length())
            lines.append(f"        {w}'d{a}: {{o_cos, o_sin}} = {{15'd{c}, 15'd{s}}};")
        lines.append("        default: {o_cos, o_sin} = '0;")
        lines.append("      endcase")
        lines.append("    end")
        lines.append("  end")
    # One if-else generate chain over the blocks
    text = "\n".join(lines)
    for b in BLOCKS[1:]:
        text = text.replace(f"  end\n  if (BLOCK == {b})", f"  end else if (BLOCK == {b})")
    text += " else begin : g_bad_block\n    $error(\"grd_acq_twiddle_rom: no table for BLOCK %0d\", BLOCK);\n  end\n\nendmodule\n"
    with open(out, "w") as f:
        f.write(text)


if __name__ == "__main__":
    main()
