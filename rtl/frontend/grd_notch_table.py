#!/usr/bin/env python3
"""Write grd_notch_table.sv, the quarter-wave sine table of the notch coefficients.

Entry j is floor(2^17 sin(2 pi (j + 0.5) / 1024) + 0.5) for j = 0..255.
Run from the repository root: python3 rtl/frontend/grd_notch_table.py
"""

import math
import pathlib

ENTRIES = 256
SCALE = 1 << 17
PERIOD = 1024


def entry(j):
    return math.floor(SCALE * math.sin(2.0 * math.pi * (j + 0.5) / PERIOD) + 0.5)


def main():
    lines = [
        "// Quarter-wave sine table of the notch coefficients, written by grd_notch_table.py",
        "module grd_notch_table (",
        "    input  logic [ 7:0] i_index,",
        "    output logic [16:0] o_value",
        ");",
        "",
        "  always_comb begin",
        "    case (i_index)",
    ]
    for j in range(ENTRIES):
        lines.append(f"      8'd{j}: o_value = 17'd{entry(j)};")
    lines += [
        "      default: o_value = '0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    out = pathlib.Path(__file__).with_name("grd_notch_table.sv")
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
