#!/usr/bin/env python3
"""Write rtl/dpq_dsa_poly_tables_pkg.sv, the twiddle tables of the ML-DSA polynomial unit.

The unit runs the transforms of FIPS 204 (Algorithms 41 and 42) in constant
geometry. In a forward layer, butterfly k of step c takes positions j and
j + 128 with j = 4c + k and writes its sum to position 2j and its difference
to 2j + 1. Each layer rotates the 8-bit position left by one, so after eight
layers the result stands in the order of Algorithm 41. At layer l the
butterfly is the one Algorithm 41 runs with zeta^BitRev8(m), m = 2^l + (j mod 2^l).

An inverse layer takes positions 2j and 2j + 1 and writes position j and
j + 128, which rotates the position right by one. At layer l it is the
butterfly of Algorithm 42 at m = 2^(7-l) + (~j mod 2^(7-l)). Every inverse
layer halves both outputs: the sum is halved in the butterfly and the
twiddle holds zeta^BitRev8(m) / 2, so eight layers give the factor
256^-1 = 8347681 of Algorithm 42.

For levels 2 to 7 (the forward layer, or 7 minus the inverse layer) m is
4x + k forward and 4x + 3 - k inverse, with the row x = 2^(level-2) +
(c' mod 2^(level-2)), c' = c forward and ~c inverse. Row 0 holds level 1
(m = 2 + (k mod 2) forward, 3 - (k mod 2) inverse). Level 0 (m = 1) is the
same for every butterfly and is given as one constant. Each table is indexed
by {k, x}.

The script simulates both data flows with these tables against Algorithms 41
and 42 before it writes the file, and fails if they disagree.

Usage: gen_dsa_poly_tables.py [OUTPUT], default rtl/dpq_dsa_poly_tables_pkg.sv.
"""

import argparse
import functools
import pathlib
import random

Q = 8380417
ZETA = 1753
N = 256
BUTTERFLIES = 4
ROWS = 64
LAYERS = 8
STEPS = 32
HALF = (Q + 1) // 2
SCALE = 8347681
DEFAULT_OUTPUT = (pathlib.Path(__file__).resolve().parent.parent / "rtl"
                  / "dpq_dsa_poly_tables_pkg.sv")


def bitrev8(value):
    return int(f"{value:08b}"[::-1], 2)


ZETAS = [pow(ZETA, bitrev8(m), Q) for m in range(N)]


def forward_index(butterfly, row):
    return 4 * row + butterfly if row else 2 + (butterfly & 1)


def inverse_index(butterfly, row):
    return 4 * row + 3 - butterfly if row else 3 - (butterfly & 1)


@functools.cache
def tables():
    forward = [ZETAS[forward_index(k, x)] for k in range(BUTTERFLIES) for x in range(ROWS)]
    inverse = [ZETAS[inverse_index(k, x)] * HALF % Q
               for k in range(BUTTERFLIES) for x in range(ROWS)]
    return forward, inverse, ZETAS[1], ZETAS[1] * HALF % Q


def twiddle_row(inverse, layer, step):
    """Row x of a layer and step, or None at level 0 (the constant)."""
    level = LAYERS - 1 - layer if inverse else layer
    column = ~step & (STEPS - 1) if inverse else step
    if level == 0:
        return None
    if level == 1:
        return 0
    top = 1 << (level - 2)
    return top | (column & (top - 1))


def twiddle(inverse, layer, step, butterfly):
    forward, backward, first, last = tables()
    row = twiddle_row(inverse, layer, step)
    if row is None:
        return last if inverse else first
    return (backward if inverse else forward)[butterfly * ROWS + row]


def fips_ntt(poly):
    """FIPS 204, Algorithm 41."""
    w = list(poly)
    m = 0
    length = 128
    while length >= 1:
        for start in range(0, N, 2 * length):
            m += 1
            for j in range(start, start + length):
                t = ZETAS[m] * w[j + length] % Q
                w[j + length] = (w[j] - t) % Q
                w[j] = (w[j] + t) % Q
        length //= 2
    return w


def fips_ntt_inverse(poly):
    """FIPS 204, Algorithm 42."""
    w = list(poly)
    m = N
    length = 1
    while length < N:
        for start in range(0, N, 2 * length):
            m -= 1
            z = -ZETAS[m] % Q
            for j in range(start, start + length):
                t = w[j]
                w[j] = (t + w[j + length]) % Q
                w[j + length] = z * (t - w[j + length]) % Q
        length *= 2
    return [x * SCALE % Q for x in w]


def geometry_ntt(poly):
    source = list(poly)
    for layer in range(LAYERS):
        target = [0] * N
        for step in range(STEPS):
            for k in range(BUTTERFLIES):
                j = 4 * step + k
                product = twiddle(False, layer, step, k) * source[j + 128] % Q
                target[2 * j] = (source[j] + product) % Q
                target[2 * j + 1] = (source[j] - product) % Q
        source = target
    return source


def geometry_ntt_inverse(poly):
    source = list(poly)
    for layer in range(LAYERS):
        target = [0] * N
        for step in range(STEPS):
            for k in range(BUTTERFLIES):
                j = 4 * step + k
                top, bottom = source[2 * j], source[2 * j + 1]
                target[j] = (top + bottom) * HALF % Q
                target[j + 128] = twiddle(True, layer, step, k) * (bottom - top) % Q
        source = target
    return source


def self_check():
    rng = random.Random(204)
    cases = [[0] * N, [Q - 1] * N, [1] + [0] * (N - 1)]
    cases += [[rng.randrange(Q) for _ in range(N)] for _ in range(4)]
    for poly in cases:
        if geometry_ntt(poly) != fips_ntt(poly):
            raise SystemExit("forward schedule does not match FIPS 204, Algorithm 41")
        if geometry_ntt_inverse(poly) != fips_ntt_inverse(poly):
            raise SystemExit("inverse schedule does not match FIPS 204, Algorithm 42")


def table_lines(name, label, values):
    lines = ["", f"  // {label}",
             f"  localparam dsa_coef_t {name}[DSA_TWIDDLE_DEPTH] = '{{"]
    for index, value in enumerate(values):
        tail = "," if index + 1 < len(values) else ""
        lines.append(f"      23'd{value}{tail}")
    lines.append("  };")
    return lines


def render():
    forward, inverse, first, last = tables()
    lines = [
        "// generated by scripts/gen_dsa_poly_tables.py, do not edit",
        "package dpq_dsa_poly_tables_pkg;",
        "",
        "  import dpq_dsa_pkg::dsa_coef_t;",
        "",
        f"  localparam int unsigned DSA_TWIDDLE_ROW_W = {(ROWS - 1).bit_length()};",
        f"  localparam int unsigned DSA_TWIDDLE_DEPTH = {BUTTERFLIES * ROWS};",
        "",
        "  // level 0, the same for every butterfly",
        f"  localparam dsa_coef_t DSA_TWIDDLE_NTT_FIRST = 23'd{first};",
        f"  localparam dsa_coef_t DSA_TWIDDLE_INTT_LAST = 23'd{last};",
    ]
    lines += table_lines("DSA_TWIDDLE_NTT", "forward twiddles by butterfly and row", forward)
    lines += table_lines("DSA_TWIDDLE_INTT", "inverse twiddles by butterfly and row, halved",
                         inverse)
    lines += ["", "endpackage"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write the ML-DSA polynomial unit's twiddles.")
    parser.add_argument("output", nargs="?", type=pathlib.Path, default=DEFAULT_OUTPUT)
    self_check()
    parser.parse_args().output.write_text(render())


if __name__ == "__main__":
    main()
