#!/usr/bin/env python3
"""Write the inverse tables of kl_gf.vh, between its two marker lines.

Run from anywhere: python3 rtl/common/kl_gf_inv.py
"""

import pathlib
import sys

# primitive polynomials, bit b the coefficient of x^b
POLYNOMIALS = {
    2: 0b111,  # x^2 + x + 1
    3: 0b1011,  # x^3 + x + 1
    4: 0b10011,  # x^4 + x + 1
    5: 0b100101,  # x^5 + x^2 + 1
    6: 0b1000011,  # x^6 + x + 1
}

BEGIN = "// begin of the generated inverse tables"
END = "// end of the generated inverse tables"
HEADER = pathlib.Path(__file__).with_name("kl_gf.vh")


def multiply(m, a, b):
    product = 0
    for bit in range(m):
        if (b >> bit) & 1:
            product ^= a << bit
    for bit in range(2 * m - 2, m - 1, -1):
        if (product >> bit) & 1:
            product ^= POLYNOMIALS[m] << (bit - m)
    return product


def inverses(m):
    table = {}
    for a in range(1, 1 << m):
        found = [x for x in range(1, 1 << m) if multiply(m, a, x) == 1]
        assert len(found) == 1, f"no unique inverse of {a} in GF(2^{m})"
        table[a] = found[0]
    return table


def function_text():
    lines = [
        BEGIN,
        "// Written by kl_gf_inv.py from the polynomials above. Edit the script, not",
        "// these lines. Fields above GF_M_MAX give 0.",
        "function [GF_M_MAX-1:0] kl_gf_inv(input [2:0] gf_m, input [GF_M_MAX-1:0] gf_a);",
        "  reg [5:0] gf_wide;",
        "  reg [5:0] gf_inverse;",
        "  integer gf_index;",
        "  begin",
        "    gf_wide = 6'd0;",
        "    for (gf_index = 0; gf_index < GF_M_MAX; gf_index = gf_index + 1) begin",
        "      gf_wide[gf_index] = gf_a[gf_index];",
        "    end",
        "    gf_inverse = 6'd0;",
        "    case (gf_m)",
    ]
    for m in sorted(POLYNOMIALS):
        guard = "" if m <= 4 else f"if (GF_M_MAX >= {m}) "
        lines.append(f"      3'd{m}: begin")
        lines.append(f"        {guard}case (gf_wide[{m - 1}:0])")
        for a, x in inverses(m).items():
            lines.append(f"          {m}'d{a}: gf_inverse = 6'd{x};")
        lines.append("          default: gf_inverse = 6'd0;")
        lines.append("        endcase")
        lines.append("      end")
    lines += [
        "      default: gf_inverse = 6'd0;",
        "    endcase",
        "    kl_gf_inv = {GF_M_MAX{1'b0}};",
        "    for (gf_index = 0; gf_index < GF_M_MAX; gf_index = gf_index + 1) begin",
        "      kl_gf_inv[gf_index] = gf_inverse[gf_index];",
        "    end",
        "  end",
        "endfunction",
        END,
    ]
    return "\n".join(lines) + "\n"


def main():
    text = HEADER.read_text()
    start = text.index(BEGIN)
    stop = text.index(END) + len(END) + 1
    HEADER.write_text(text[:start] + function_text() + text[stop:])
    return 0


if __name__ == "__main__":
    sys.exit(main())
