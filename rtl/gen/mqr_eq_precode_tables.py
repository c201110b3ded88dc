#!/usr/bin/env python3
"""Write the equalizer's precoder table for spatial multiplexing.

mqr_eq_precode_rom.v holds P/2, where P = sqrt(N) W D U sends every one of
the N ports at unit power and W D U is the precoding matrix of 3GPP TS 36.211,
sections 6.3.4.2.1 (closed loop, D U = I) and 6.3.4.2.2 (large-delay CDD),
with the codebooks of tables 6.3.4.2.3-1 and 6.3.4.2.3-2. Each component is
round(2^19 * value), halves up, as 20-bit two's complement. The equalizer
restores the factor 2 in the exponent of the effective channel.

The address is {open_loop, four_ports, layers - 1, select, half}. select is the
PMI in closed loop, and {k, d} in open loop with d = i mod layers and
k = floor(i / layers) mod 4. half picks layers 0 and 1 or layers 2 and 3. The
word holds eight entries, entry j * 4 + p for port p and layer 2 * half + j,
each {Q, I}.
"""

import cmath
import math
import os

FRAC = 19
WIDTH = 20
SCALE = 2**FRAC
MASK = (1 << WIDTH) - 1
WORD_W = 8 * 2 * WIDTH

U4 = [
    [1, -1, -1, -1],
    [1, -1j, 1, 1j],
    [1, 1, -1, 1],
    [1, 1j, 1, -1j],
    [1, (-1 - 1j) / math.sqrt(2), -1j, (1 - 1j) / math.sqrt(2)],
    [1, (1 - 1j) / math.sqrt(2), 1j, (-1 - 1j) / math.sqrt(2)],
    [1, (1 + 1j) / math.sqrt(2), -1j, (-1 + 1j) / math.sqrt(2)],
    [1, (-1 + 1j) / math.sqrt(2), 1j, (1 + 1j) / math.sqrt(2)],
    [1, -1, 1, 1],
    [1, -1j, -1, -1j],
    [1, 1, 1, -1],
    [1, 1j, -1, 1j],
    [1, -1, -1, 1],
    [1, -1, 1, -1],
    [1, 1, -1, -1],
    [1, 1, 1, 1],
]

# column sets of table 6.3.4.2.3-2 for two, three and four layers
COLUMNS = [
    ("14", "124", "1234"),
    ("12", "123", "1234"),
    ("12", "123", "3214"),
    ("12", "123", "3214"),
    ("14", "124", "1234"),
    ("14", "124", "1234"),
    ("13", "134", "1324"),
    ("13", "134", "1324"),
    ("12", "124", "1234"),
    ("14", "134", "1234"),
    ("13", "123", "1324"),
    ("13", "134", "1324"),
    ("12", "123", "1234"),
    ("13", "123", "1324"),
    ("13", "123", "3214"),
    ("12", "123", "1234"),
]

# table 6.3.4.2.3-1, each matrix with its scale
TWO_PORT = {
    1: [[[1], [1]], [[1], [-1]], [[1], [1j]], [[1], [-1j]]],
    2: [[[1, 0], [0, 1]], [[1, 1], [1, -1]], [[1, 1], [1j, -1j]]],
}
TWO_PORT_SCALE = {1: [1 / math.sqrt(2)] * 4, 2: [1 / math.sqrt(2), 0.5, 0.5]}


def matmul(left, right):
    return [
        [sum(left[r][k] * right[k][c] for k in range(len(right))) for c in range(len(right[0]))]
        for r in range(len(left))
    ]


def householder(index):
    u = U4[index]
    norm = sum(abs(x) ** 2 for x in u)
    return [[(1 if r == c else 0) - 2 * u[r] * u[c].conjugate() / norm for c in range(4)] for r in range(4)]


def four_port(index, layers):
    full = householder(index)
    if layers == 1:
        cols = [0]
    else:
        cols = [int(ch) - 1 for ch in COLUMNS[index][layers - 2]]
    scale = 1 / math.sqrt(layers)
    return [[full[r][c] * scale for c in cols] for r in range(4)]


def two_port(index, layers):
    base = TWO_PORT[layers][index]
    return [[x * TWO_PORT_SCALE[layers][index] for x in row] for row in base]


def cdd(layers, d):
    delay = [[cmath.exp(-2j * math.pi * d * m / layers) if m == n else 0 for n in range(layers)] for m in range(layers)]
    dft = [[cmath.exp(-2j * math.pi * m * n / layers) / math.sqrt(layers) for n in range(layers)] for m in range(layers)]
    return matmul(delay, dft)


def matrices():
    """Yield (open_loop, four_ports, layers, select, P) for every legal precoder."""
    for pmi in range(4):
        yield 0, 0, 1, pmi, two_port(pmi, 1)
    # two layers: pmi n is codebook index n + 1 (3GPP TS 36.213, section 7.2.4)
    for pmi in range(2):
        yield 0, 0, 2, pmi, two_port(pmi + 1, 2)
    for layers in range(1, 5):
        for pmi in range(16):
            yield 0, 1, layers, pmi, four_port(pmi, layers)
    for d in range(2):
        yield 1, 0, 2, d, matmul(two_port(0, 2), cdd(2, d))
    for layers in range(2, 5):
        for k in range(4):
            for d in range(layers):
                yield 1, 1, layers, k * 4 + d, matmul(four_port(12 + k, layers), cdd(layers, d))


def fixed(value):
    scaled = value * SCALE
    frac = scaled - math.floor(scaled)
    if abs(frac - 0.5) < 1e-6:
        raise ValueError(f"component {value} lies on a rounding half")
    result = math.floor(scaled + 0.5)
    if not -(1 << (WIDTH - 1)) <= result < (1 << (WIDTH - 1)):
        raise ValueError(f"component {value} does not fit")
    return result


def word(matrix, half):
    ports = len(matrix)
    layers = len(matrix[0])
    stored = math.sqrt(ports) / 2
    fields = []
    for j in range(2):
        for p in range(4):
            layer = 2 * half + j
            value = matrix[p][layer] if (p < ports and layer < layers) else 0
            value = complex(value) * stored
            fields.append((fixed(value.real), fixed(value.imag)))
    bits = 0
    for index, (real, imag) in enumerate(fields):
        bits |= ((imag & MASK) << WIDTH | (real & MASK)) << (2 * WIDTH * index)
    return bits


def main():
    rtl = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    lines = []
    lines.append("// generated by rtl/gen/mqr_eq_precode_tables.py, do not edit")
    lines.append("module mqr_eq_precode_rom (")
    lines.append("    input  wire [8:0]   address,")
    lines.append(f"    output reg  [{WORD_W - 1}:0] coef")
    lines.append(");")
    lines.append("")
    lines.append("  always @(*) begin")
    lines.append("    case (address)")
    for open_loop, four_ports, layers, select, matrix in matrices():
        for half in range(2 if layers > 2 else 1):
            address = (open_loop << 8) | (four_ports << 7) | ((layers - 1) << 5) | (select << 1) | half
            lines.append(f"      9'd{address}: coef = {WORD_W}'h{word(matrix, half):0{WORD_W // 4}x};")
    lines.append(f"      default: coef = {WORD_W}'d0;")
    lines.append("    endcase")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(os.path.join(rtl, "mqr_eq_precode_rom.v"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
