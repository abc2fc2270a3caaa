#!/usr/bin/env python3
"""Write the inverse tables of kl_gf.vh between its two marker lines, from the
polynomials that the header itself declares.

Run from anywhere: python3 rtl/common/kl_gf_inv.py [--check]
"""

import argparse
import pathlib
import re
import sys

BEGIN = "// begin of the generated inverse tables"
END = "// end of the generated inverse tables"
HEADER = pathlib.Path(__file__).with_name("kl_gf.vh")
POLYNOMIAL = re.compile(r"^localparam integer KL_GF_POLY_(\d) = 'b([01]+);$", re.MULTILINE)
FIELDS = range(2, 7)


def polynomials(text):
    """The header's primitive polynomials by m, bit b the coefficient of x^b."""
    found = {int(m): int(bits, 2) for m, bits in POLYNOMIAL.findall(text)}
    if sorted(found) != list(FIELDS):
        raise ValueError(f"{HEADER.name} declares polynomials for m = {sorted(found)}, "
                         f"expected {list(FIELDS)}")
    for m, poly in found.items():
        if poly.bit_length() != m + 1:
            raise ValueError(f"KL_GF_POLY_{m} is not of degree {m}")
    return found


def multiply(poly, m, a, b):
    product = 0
    for bit in range(m):
        if (b >> bit) & 1:
            product ^= a << bit
    for bit in range(2 * m - 2, m - 1, -1):
        if (product >> bit) & 1:
            product ^= poly << (bit - m)
    return product


def inverses(poly, m):
    table = {}
    for a in range(1, 1 << m):
        found = [x for x in range(1, 1 << m) if multiply(poly, m, a, x) == 1]
        if len(found) != 1:
            raise ValueError(f"no unique inverse of {a} in GF(2^{m}), KL_GF_POLY_{m} is reducible")
        table[a] = found[0]
    return table


def function_text(polys):
    # laid out as the formatter leaves it, so that formatting the header keeps the check clean
    lines = [
        BEGIN,
        "// Written by kl_gf_inv.py from the polynomials above. Edit the script, not",
        "// these lines. Fields above GF_M_MAX give 0.",
        "function [GF_M_MAX-1:0] kl_gf_inv(input [2:0] gf_degree, input [GF_M_MAX-1:0] gf_a);",
        "  reg [5:0] gf_wide;",
        "  reg [5:0] gf_inverse;",
        "  integer gf_index;",
        "  begin",
        "    gf_wide = 6'd0;",
        "    for (gf_index = 0; gf_index < GF_M_MAX; gf_index = gf_index + 1) begin",
        "      gf_wide[gf_index] = gf_a[gf_index];",
        "    end",
        "    gf_inverse = 6'd0;",
        "    case (gf_degree)",
    ]
    for m in FIELDS:
        lines.append(f"      3'd{m}: begin")
        if m <= 4:
            indent = " " * 8
        else:
            lines.append(f"        if (GF_M_MAX >= {m})")
            indent = " " * 10
        lines.append(f"{indent}case (gf_wide[{m - 1}:0])")
        for a, x in inverses(polys[m], m).items():
            lines.append(f"{indent}  {m}'d{a}: gf_inverse = 6'd{x};")
        lines.append(f"{indent}  default: gf_inverse = 6'd0;")
        lines.append(f"{indent}endcase")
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
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="exit 1 when the header's tables differ from the generated ones")
    args = parser.parse_args()

    text = HEADER.read_text()
    if text.count(BEGIN) != 1 or text.count(END) != 1:
        print(f"{HEADER.name}: expected one of each marker line", file=sys.stderr)
        return 1
    start = text.index(BEGIN)
    stop = text.index(END) + len(END) + 1
    try:
        generated = function_text(polynomials(text))
    except ValueError as error:
        print(f"{HEADER.name}: {error}", file=sys.stderr)
        return 1

    if args.check:
        if text[start:stop] != generated:
            print(f"{HEADER.name}: the inverse tables differ from the output of "
                  f"{pathlib.Path(__file__).name}", file=sys.stderr)
            return 1
        print(f"{HEADER.name}: the inverse tables match their polynomials")
        return 0

    HEADER.write_text(text[:start] + generated + text[stop:])
    return 0


if __name__ == "__main__":
    sys.exit(main())
